# Menkent-RDC

Menkent-RDC is a digital read/write channel for nearline hard disk drives,
written in SystemVerilog. It takes eight 6-bit ADC samples per cycle at
360 MHz and delivers decoded 4 KiB sectors on a 64-bit AXI4-Stream. It has a
write path with an LDPC encoder, 16 zone parameter sets and APB4 registers.
The design is specified in `doc/`, starting with `doc/interface.rst`.

```
            +-------------------------------- mk_channel --------------------------------+
 ADC ------>| mk_cond -> mk_itr -> mk_eq -> mk_frame -> mk_det (line) -> mk_slot_store    |
            |                                  |                         |      ^        |
            |                               mk_sched ---> mk_engine (mk_ldpc) ---+        |
            |                                  |                         |               |
            |                               mk_commit <------------------+               |--> read stream
 write ---->| mk_wpath (CRC, scrambler, encoder, media sequencer, precompensation)       |--> writer driver
 APB4 ----->| mk_regs, mk_gates, mk_code_loader (zone sets, code lists, FIFOs)            |
            +----------------------------------------------------------------------------+
```

## Status

The SR and TDMR builds are integrated from ADC pins to read stream and from
write stream to writer-driver pins, and both pass lint and elaboration. In
the SR build a sector written through the write stream, rendered by the
channel generator and read back decodes to the written data for both target
codes (`make test-rt_write_read`), with the first pass only and one engine
in use at a time. The table gives each unit and its verification.

| Unit | Module | Built | Verified by |
| --- | --- | --- | --- |
| Registers, gates, code loader | `mk_regs`, `mk_gates`, `mk_code_loader` | yes | `test-top_regs`, `test-top_gates`, `test-top_loader`, gate proof |
| Write path | `mk_wpath` | yes | `test-write_basic`, `test-write_errors`, `test-write_random`, `test-write_drop` against the C model, intake and rate proofs |
| Conditioning | `mk_cond` | baseline, asymmetry, AGC | `test-front_cond` against the C model |
| Timing recovery | `mk_itr` | yes | `test-itr_acq`, `test-itr_sector`, `test-itr_b2b`, `test-itr_tdmr`, `test-itr_track`, `test-itr_model` and its variants against the C model, elastic-buffer proof |
| Equalizer | `mk_eq`, `mk_fir` | FIR, slicer, error energy | `test-front_chain`, `test-front_chain_tdmr` against the C model, `test-eq_energy` |
| Framing | `mk_frame` | yes | `test-front_chain`, `test-front_chain_tdmr` against the C model, `test-frame_sm2`, `test-rt_false_sync` |
| Soft detector | `mk_det` | yes | `test-det_model` against the C model, `test-det_ideal`, schedule proof |
| LDPC decoder | `mk_ldpc` | yes | `test-ldpc_codes`, `test-ldpc_small` against the C model, hazard proof (bounded) |
| Engine | `mk_engine` | first pass | `test-ldpc_engine` against the C model |
| Scheduler | `mk_sched` | yes | `test-sched_directed`, `test-sched_random`, `test-sched_odd`, ordering and ownership proofs |
| Slot store | `mk_slot_store` | yes | top-level round-trip tests (`test-rt_*`) |
| Commit | `mk_commit` | yes | top-level round-trip tests (`test-rt_*`) |
| Detector adaptation | `mk_det_adapt` | no | |
| Recovery | `mk_recovery` | yes | `test-recovery` alone, `test-rec_redecode`, `test-rec_b2b`, `test-rec_reset` at the top |
| Servo | `mk_servo` | no | |

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Acquisition, rms timing error after 96 preamble bits, ratios 1.02 to 2.4 at ±0.3%, every gate | under 4% | not met: worst gate 15.49%, 27 of 448 gates (32 per point) at or above 4%, 6 of 14 points missed (double-precision loop model) | `make itr-acq-model` |
| Acquisition in RTL, whole sector at ratio 1.02, +0.3% | under 4% | 2.88% over bits 96 to 1,119, elastic buffer level 7 to 15 | `make test-itr_sector` |
| Acquisition in RTL, every gate, 32 gates per point at 7 ratios and ±0.3% | under 4% | not met: worst gate 10.41%, 31 of 448 gates at or above 4%, 9 of 14 points missed | `make itr-acq-rtl` |
| LDPC cycles per iteration, loaded order | 600 to 800 | 569 (23 x 152), 562 (17 x 152) | `make test-ldpc_codes` |
| Fixed point against double precision, decoder alone, 2,000 frames per point at FER 1e-2 | within 0.25 dB | 0.047 dB (23 x 152), 0.047 dB (17 x 152) | `make model-ldpc-gap` |
| Fixed point against double precision, detector and decoder, first pass, 1,000 sectors per point at 1e-2 | within 0.25 dB over 2,000 sectors | 0.034 dB (23 x 152), 0.069 dB (17 x 152) | `make model-chain-gap` with the sector count, failure rate and SNR points given in `doc/spec/model.rst` (the default run is 300 sectors at 1e-1) |
| Write-read round trip, both codes, ratios 1.02, 1.5 and 2.4 with ±0.3%, 23 and 30 dB | decoded data equal to the written data | equal, status OK | `make test-rt_write_read`, `test-rt_offset`, `test-rt_noisy` |
| Throughput, 48 back-to-back sectors with two engines | every decodable sector delivered | not measured | |

## Test command

```
make ci
```

`make ci` runs `lint` (Verilator `-Wall`, slang and Verible formatting on both
builds and on every unit), then `elab` (Yosys on both builds, no latch, loop
or driver fault), `formal` (SymbiYosys) and `test` (every registered test,
closing with a `N passed, N failed` line) side by side, and then `mutants`.
Top-level tests share one Verilator build per configuration and pick their
test with `+test=NAME` (`doc/spec/testbench.rst`).
CI calls it from `.ci/run`, which installs the Debian packages the build
needs and checks that the HDL tools of the machine are present.

## Known issues

Features not built yet:

- Detector predictor and bias adaptation (`mk_det_adapt`), LMS of the
  equalizer taps and target with freeze and restore, and the write-back of
  adapted values. The registers already accept write-back.
- Global iterations. Engines decode the first-pass LLRs only, and the
  engine's own FIR and detector are not instantiated.
- Servo (`mk_servo`). The servo stream is held idle and a servo gate only
  broadcasts its zone set.
- The erasure FIFO (`ERASE_STAT`, `ERASE_LEVEL`) with each sector's
  erased-bit count. Both offsets are still gaps. The C model does not cover
  the erasure detectors, so `test-front_cond` runs with them off.
- RAM macro mapping for synthesis, and with it `make synth` and `make pnr`.
  The wrappers hold behavioural arrays, which the ASAP7 flow refuses above
  4,096 bits.
- The coverage target.

Targets and checks not met or not yet run:

- `test-rt_asperity` fails (in `KNOWN_FAIL`). Its second sector ends with
  status `ITER`, with the erasure detectors on or off, because the asperity
  covers the first eight bits of that gate, where acquisition takes its first
  phase estimate.
- The erasure detectors see three words ahead, so an event's leading
  extension is cut to 4 − count words when `ERASE_PRE` + count exceeds 4.

- Throughput (48 back-to-back sectors with two engines) is not measured.
- Accuracy is measured for the decoder alone over 2,000 frames per point, and
  for detector and decoder over 1,000 sectors per point, not the 2,000 the
  target asks. Timing recovery and the equalizer are not in that chain.
- Acquisition misses 4% when each gate is judged on its own, as the target
  requires. Over 32 gates per point, 6 of 14 points miss in the model (worst
  gate 15.49%, `make itr-acq-model`) and 9 of 14 in RTL (worst gate 10.41%,
  `make itr-acq-rtl`), at every ratio from 1.02 to 1.5 and in one RTL gate
  at 2.4.
- The LDPC hazard proof is bounded at depth 32 (about two iterations of a
  four-block code). Neither PDR nor k-induction completed.
- The scheduler proofs cover safety only. Liveness is checked by the
  testbench, whose reference model was written by the scheduler's designer.
- Conditioning, equalizer and framing are compared with the C model in
  unit-chain benches (`test-front_cond`, `test-front_chain`). At the top
  level the round-trip tests compare decoded sectors with the written data,
  not yet with the C model sector by sector, and the status beat's iteration,
  corrected-bit and energy fields are printed but not checked.
- The detector is compared with the C model on the model's own
  partial-response samples, not yet on channel-generator samples through the
  equalizer.
- Top-level tests for findings R1 (read stream held off for nine sector
  times), R3 (zone write after each gate with both engines busy), R10 and R11
  do not exist yet.
- The time of a whole `make ci` on a quiet 8-core machine has not been
  measured since the top-level tests moved to one build per configuration.
  On a shared 8-core machine with a load average of 25 to 44, from an empty
  build folder, `make test JOBS=4` took 15 min 13 s (992 CPU seconds) and
  `make mutants JOBS=4` took 18 min 42 s (1,569 CPU seconds). `make elab`
  took 9 min 30 s under the same load, side by side with the mutants.
- Six mutant rows survive with neither a killing test nor a proof (M08 in
  timing recovery, M14 in framing, M21 and M22 in the slot store, M23 and
  M24 in commit). They are listed in `dv/mutants/known.txt` with the argument
  for each and do not fail CI. Most sit on lines whose fault the design
  masks, which the round-trip tests cannot see. Two rows are waived (M02,
  M06) and two are proved equivalent with eqy (M10, M16,
  `make eqy-M10 eqy-M16`, outside CI). Rows are drawn for the 12 built
  units, 24 of the 30. The rows of the detector adaptation, recovery and
  servo wait for those units.

Weaknesses found and left:

- The LDPC stop rule needs one whole iteration without a flipped decision, so
  a converging sector runs about one iteration (560 cycles) more than an
  end-of-iteration syndrome check would.
- The loader does not check the decoder's limit of 64 blocks per layer. A
  longer layer is caught only by a simulation assertion.
- The third predictor tap of the detector leaves out the *G2* term of its
  noise level, because that bit is not on a 5-bit branch.
- The timing tracking detector uses its own fixed 3-tap filter and slicer,
  and only reader 0 drives the loop in TDMR.
- The write path queues at most eight write gates whose packets have not
  arrived. A further gate is dropped with `WGATE_DROPPED` and a `DROPPED`
  write status and still consumes its packet (`make test-write_drop`). Up to
  255 dropped gates can wait; a gate beyond that is lost without a status or
  a packet, a limit no test reaches.
- If no victim exists at a sync mark (more than SLOTS − 2 sectors in their
  line pass at once), the new sector ends itself as `FORCED`.
- A buffer freed by a commit in the same cycle as a sync mark is not seen,
  so a sector can be force-ended one cycle early.
- A recovery result starts on the read stream only while no gate is open and
  no sector is on its way to the stream, but a record that becomes ready
  while a result streams (a short gate without a sync mark, or a long hold
  of `TREADY`) waits for the result's status beat.
- The top-level recovery tests check results against the written payload
  and the specification's statuses only. The C model has no recovery jobs,
  so a job's iteration count is not compared with it.
- `RERROR` code `CODE` cannot occur in the channel, because a code load is
  refused while a recovery slot holds a buffer. Only `test-recovery` reaches
  it.
