#!/usr/bin/env python3
"""Target LDPC codes for the channel: decoder list, encoder list and shape."""

import argparse
import os
import sys

Z = 256
NB = 152
PAYLOAD_BITS = 32800
NNZ_MAX = 768
CHECKSUM_MULT = 2654435761

SEED_CODE_23X152 = 0x23152A
SEED_CODE_17X152 = 0x17152B

# Information column weights per code: (weight, column count)
CODES = {
    "code_23x152": {"mb": 23, "seed": SEED_CODE_23X152, "weights": [(3, 30), (4, 69), (5, 30)]},
    "code_17x152": {"mb": 17, "seed": SEED_CODE_17X152, "weights": [(3, 45), (4, 65), (5, 25)]},
}

MASK64 = (1 << 64) - 1
LANE_MASK = (1 << Z) - 1


class SplitMix64:
    """Seeded generator that does not depend on the Python version."""

    def __init__(self, seed):
        self.state = seed & MASK64

    def next(self):
        self.state = (self.state + 0x9E3779B97F4A7C15) & MASK64
        value = self.state
        value = ((value ^ (value >> 30)) * 0xBF58476D1CE4E5B9) & MASK64
        value = ((value ^ (value >> 27)) * 0x94D049BB133111EB) & MASK64
        return value ^ (value >> 31)

    def below(self, bound):
        return self.next() % bound

    def shuffle(self, items):
        for i in range(len(items) - 1, 0, -1):
            j = self.below(i + 1)
            items[i], items[j] = items[j], items[i]


def rotate_down(mask, shift):
    """Move bit l to bit (l - shift) mod Z (variable lanes to check lanes)."""
    shift %= Z
    return ((mask >> shift) | (mask << (Z - shift))) & LANE_MASK


def rotate_up(mask, shift):
    """Move bit i to bit (i + shift) mod Z (check lanes to variable lanes)."""
    return rotate_down(mask, Z - (shift % Z))


def reach_checks(blocks, mb, column, depth, skip=None):
    """Check lanes per layer reachable from variable (column, lane 0) within depth steps.

    skip removes the single lifted edge of block skip = (layer, column, shift) at
    lane 0, so the result measures the shortest cycle through that edge.
    """
    var = {column: 1}
    chk = [0] * mb
    reached = []
    for step in range(depth):
        if step % 2 == 0:
            new = [0] * mb
            for (r, c, s) in blocks:
                mask = var.get(c, 0)
                if skip is not None and (r, c, s) == skip:
                    mask &= ~1
                if mask:
                    new[r] |= rotate_down(mask, s)
            chk = [a | b for a, b in zip(chk, new)]
            reached.append(list(chk))
        else:
            new_var = dict(var)
            for (r, c, s) in blocks:
                mask = chk[r]
                if skip is not None and (r, c, s) == skip:
                    mask &= ~(1 << ((-s) % Z))
                if mask:
                    new_var[c] = new_var.get(c, 0) | rotate_up(mask, s)
            var = new_var
    return chk, reached


def lifted_girth(blocks, mb, limit=12):
    """Shortest cycle of the lifted Tanner graph, or None if longer than limit."""
    best = None
    for block in blocks:
        r, c, s = block
        target = 1 << ((-s) % Z)
        _, reached = reach_checks(blocks, mb, c, limit - 1, skip=block)
        for step, chk in enumerate(reached):
            if chk[r] & target:
                length = 2 * step + 2
                if best is None or length < best:
                    best = length
                break
    return best


def base_girth(blocks, mb, limit=12):
    """Shortest cycle of the base graph with every shift taken as zero."""
    plain = [(r, c, 0) for (r, c, _) in blocks]
    best = None
    for block in plain:
        r, c, _ = block
        rows = {}
        for (rr, cc, _) in plain:
            rows.setdefault(cc, set()).add(rr)
        cols = {}
        for (rr, cc, _) in plain:
            cols.setdefault(rr, set()).add(cc)
        # Breadth-first search without the edge itself
        dist = {("v", c): 0}
        frontier = [("v", c)]
        length = None
        for step in range(1, limit):
            nxt = []
            for kind, node in frontier:
                if kind == "v":
                    neighbours = [("c", x) for x in rows[node]]
                else:
                    neighbours = [("v", x) for x in cols[node]]
                for nb in neighbours:
                    if (kind, node, nb) == ("v", c, ("c", r)):
                        continue
                    if nb not in dist:
                        dist[nb] = step
                        nxt.append(nb)
            if ("c", r) in dist:
                length = dist[("c", r)] + 1
                break
            frontier = nxt
        if length is not None and (best is None or length < best):
            best = length
        if best == 4:
            break
    return best


def choose_rows(rng, mb, weights, k):
    """Pick the layers of every information column.

    No two layers of a column are cyclically adjacent, so consecutive layers
    (the last and the first included) share no information column. Layer
    weights and layer-pair reuse are kept balanced.
    """
    column_weights = []
    for weight, count in weights:
        column_weights += [weight] * count
    assert len(column_weights) == k
    rng.shuffle(column_weights)

    layer_load = [0] * mb
    pair_use = {}
    rows = []
    for weight in column_weights:
        chosen = []
        for _ in range(weight):
            candidates = []
            for r in range(mb):
                if r in chosen:
                    continue
                if any((r - q) % mb in (1, mb - 1) for q in chosen):
                    continue
                cost = layer_load[r] * 64
                cost += sum(pair_use.get((min(r, q), max(r, q)), 0) for q in chosen) * 16
                cost += rng.below(16)
                candidates.append((cost, r))
            candidates.sort()
            chosen.append(candidates[0][1])
        for r in chosen:
            layer_load[r] += 1
        for a in chosen:
            for b in chosen:
                if a < b:
                    pair_use[(a, b)] = pair_use.get((a, b), 0) + 1
        rows.append(sorted(chosen))
    return rows


def build_code(name, spec):
    mb = spec["mb"]
    k = NB - mb
    m = mb // 2
    rng = SplitMix64(spec["seed"])
    x = 1 + rng.below(Z - 1)

    # Place the dual-diagonal parity part
    blocks = [(0, k, x), (m, k, 0), (mb - 1, k, x)]
    for j in range(1, mb):
        blocks += [(j - 1, k + j, 0), (j, k + j, 0)]

    # Pick the information layers, then the shifts of the heaviest columns first
    rows = choose_rows(rng, mb, spec["weights"], k)
    fallback = 0
    for c in sorted(range(k), key=lambda column: (-len(rows[column]), column)):
        for r in rows[c]:
            allowed = None
            for depth in (5, 3):
                chk, _ = reach_checks(blocks, mb, c, depth)
                allowed = [s for s in range(Z) if not (chk[r] >> ((-s) % Z)) & 1]
                if allowed:
                    break
                fallback += 1
            if not allowed:
                sys.exit(f"{name}: no shift avoids a 4-cycle at layer {r} column {c}")
            blocks.append((r, c, allowed[rng.below(len(allowed))]))

    if len(blocks) > NNZ_MAX:
        sys.exit(f"{name}: {len(blocks)} blocks exceed {NNZ_MAX}")
    return {"mb": mb, "k": k, "m": m, "x": x, "blocks": blocks, "fallback": fallback}


def decoder_order(code):
    """Order each layer's columns to keep the next layer's columns early."""
    mb = code["mb"]
    by_layer = [[] for _ in range(mb)]
    for (r, c, s) in code["blocks"]:
        by_layer[r].append((c, s))
    ordered = []
    for r in range(mb):
        nxt = {c for c, _ in by_layer[(r + 1) % mb]}
        prv = {c for c, _ in by_layer[(r - 1) % mb]}

        def rank(entry):
            c = entry[0]
            if c in nxt and c not in prv:
                group = 0
            elif c in prv and c not in nxt:
                group = 2
            else:
                group = 1
            return (group, c)

        ordered.append(sorted(by_layer[r], key=rank))
    return ordered


def shared_columns(code):
    mb = code["mb"]
    cols = [set() for _ in range(mb)]
    for (r, c, _) in code["blocks"]:
        cols[r].add(c)
    info = [len({c for c in cols[r] & cols[(r + 1) % mb] if c < code["k"]}) for r in range(mb)]
    every = [len(cols[r] & cols[(r + 1) % mb]) for r in range(mb)]
    return max(info), max(every)


def rotl32(value, amount):
    return ((value << amount) | (value >> (32 - amount))) & 0xFFFFFFFF


def checksum(code):
    total = 0
    for (r, c, s) in code["blocks"]:
        if c < code["k"]:
            p = (((r * NB + c) * Z + s) * CHECKSUM_MULT) & 0xFFFFFFFF
            total = (total + (p ^ rotl32(p, 13) ^ rotl32(p, 27))) & 0xFFFFFFFF
    return total


def write_files(outdir, name, code, girth, plain_girth):
    banner = "// Generated by python3 dv/gen/make_codes.py, do not edit\n"
    mb, k = code["mb"], code["k"]

    # Write the decoder list
    layers = decoder_order(code)
    dec = []
    for r in range(mb):
        for i, (c, s) in enumerate(layers[r]):
            last = 1 if i == len(layers[r]) - 1 else 0
            dec.append((last << 16) | (s << 8) | c)
    with open(os.path.join(outdir, f"{name}_dec.hex"), "w") as f:
        f.write(banner)
        f.writelines(f"{e:08x}\n" for e in dec)

    # Write the encoder list
    by_column = [[] for _ in range(k)]
    for (r, c, s) in code["blocks"]:
        if c < k:
            by_column[c].append((r, s))
    enc = []
    for c in range(k):
        entries = sorted(by_column[c])
        for i, (r, s) in enumerate(entries):
            last = 1 if i == len(entries) - 1 else 0
            enc.append((last << 16) | (s << 8) | r)
    with open(os.path.join(outdir, f"{name}_enc.hex"), "w") as f:
        f.write(banner)
        f.writelines(f"{e:08x}\n" for e in enc)

    # Write the shape and figures
    info_shared, all_shared = shared_columns(code)
    layer_weights = [len(l) for l in layers]
    column_weights = [len(e) for e in by_column]
    fields = [
        ("MB", mb),
        ("NB", NB),
        ("K", k),
        ("Z", Z),
        ("X", code["x"]),
        ("M", code["m"]),
        ("BLOCKS", len(code["blocks"])),
        ("DEC_ENTRIES", len(dec)),
        ("ENC_ENTRIES", len(enc)),
        ("CHECKSUM", f"0x{checksum(code):08x}"),
        ("GIRTH", girth),
        ("BASE_GIRTH", plain_girth),
        ("LAYER_WEIGHT_MIN", min(layer_weights)),
        ("LAYER_WEIGHT_MAX", max(layer_weights)),
        ("COLUMN_WEIGHT_MIN", min(column_weights)),
        ("COLUMN_WEIGHT_MAX", max(column_weights)),
        ("SHARED_INFO_MAX", info_shared),
        ("SHARED_ALL_MAX", all_shared),
        ("TRANSMITTED_BITS", NB * Z - (k * Z - PAYLOAD_BITS)),
    ]
    with open(os.path.join(outdir, f"{name}.txt"), "w") as f:
        f.write(banner)
        f.writelines(f"{key} {value}\n" for key, value in fields)
    return fields


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("outdir", nargs="?", default="dv/tests/cases/codes")
    args = parser.parse_args()
    os.makedirs(args.outdir, exist_ok=True)

    for name, spec in CODES.items():
        print(f"make_codes: building {name}", flush=True)
        code = build_code(name, spec)
        print(f"make_codes: {name} has {len(code['blocks'])} blocks, "
              f"{code['fallback']} shifts fell back to girth 6, checking girth", flush=True)
        girth = lifted_girth(code["blocks"], code["mb"])
        plain_girth = base_girth(code["blocks"], code["mb"])
        if girth is None or girth < 6:
            sys.exit(f"{name}: lifted girth {girth} is below 6")
        fields = write_files(args.outdir, name, code, girth, plain_girth)
        print("make_codes: " + ", ".join(f"{k}={v}" for k, v in fields), flush=True)


if __name__ == "__main__":
    main()
