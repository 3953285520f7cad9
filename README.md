# Menkent-RDC

Menkent-RDC is a digital read/write channel for nearline hard disk drives,
written in SystemVerilog. It takes eight 6-bit ADC samples per cycle at
360 MHz and delivers decoded 4 KiB sectors on a 64-bit AXI4-Stream. It has a
write path with an LDPC encoder, a servo demodulator, 16 zone parameter sets
and APB4 registers. The design is specified in the documents under `doc/`,
starting with the interface description. The release notes give the state of
every requirement and the tests of each unit.

```
            +---------------------------- mk_channel ----------------------------------------+
 ADC ------>| mk_cond -> mk_itr -> mk_eq (LMS) -> mk_frame -> mk_det (line) -> mk_slot_store |
            |    |                                mk_det_adapt                      ^  |     |
            |    |                                                                  |  v     |
            |    |        mk_sched, mk_recovery -> mk_engine x2 (mk_fir, mk_det, mk_ldpc)    |
            |    |                                                                     |     |
            |    |                                                      mk_commit <----+     |--> read stream
            |    +--> mk_servo                                                               |--> servo stream
 write ---->| mk_wpath (CRC, scrambler, encoder, media sequencer, precompensation)           |--> writer driver
 APB4 ----->| mk_regs, mk_regs_zone, mk_gates, mk_code_loader (zone sets, code lists)        |
            +--------------------------------------------------------------------------------+
```

## Features

- SR build with one reader and TDMR build with two readers combined ahead of detection, both run end to end from ADC pins to read stream and from write stream to writer-driver pins.
- Conditioning with baseline restore, asymmetry correction, AGC, and asperity and drop-out erasure flags.
- Interpolated timing recovery at 1.02 to 2.4 samples per bit with six-window acquisition, acquisition gains and, in TDMR, a weighted two-reader stream into the tracking detector.
- 16-tap equalizer with LMS of taps and target, and detector adaptation of predictors, biases, weights and offsets.
- Framing with preamble qualification, sync-mark tolerance and a second sync mark.
- Max-log-MAP soft detector with 32 noise conditions, and layered min-sum LDPC decoding of a code loaded over APB.
- Two engines (1 to 4) with global iterations funded from a shared credit pool, 8 slots (4 to 16) and in-order commit.
- Recovery re-decoding of kept samples on command, and a servo demodulator.
- Write path with systematic encoding, scrambling, preamble and sync insertion and precompensation codes.
- Every unit compared with the C model, and the four required properties proved with SymbiYosys.

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Throughput, fastest zone (ratio 1.02, +0.3%), two engines, 48 sectors at 19 dB | every sector the model decodes delivered in order, no overrun | met: 38 of 38 delivered `OK` in order, 33 global iterations as the model, no force-end or mismatch | `make test-rt_throughput` |
| Four engines, 16 slots, 48 sectors at 19 dB, one sector time per engine | as above, all four engines in a global iteration at once | 38 of 38 `OK` in order, 43 global iterations as the model, never four at once (known failure) | `make test-rt_range_wide` (outside CI) |
| Four engines at 18 dB, global limit 3 | all four engines in a global iteration at once | met: 24 sectors, 57 global iterations as the model | `make test-rt_range_global` (outside CI) |
| Seeds with four engines at once at 19 dB, model only | | none of 40 (at most three in 30, two in 10) | `make range-wide-search` |
| One engine, 4 slots, 16 sectors at 18 dB, read stream held off | force-ends and recovery moves as the model, no stall | equal: 3 force-ends, 2 refused gates, 2 buffers to recovery | `make test-rt_range_forced` (outside CI) |
| Hard sectors at 18 dB with the controller reading (design review R7) | no force-end | none, 26 of 32 ended at their deadline as the model | `make test-rt_deadline` |
| Acquisition, double-precision model, 448 gates at 7 ratios and ±0.3% | every gate under 4% | missed: worst 4.23%, 1 gate, 1 of 14 points; second seed set worst 3.70% | `make itr-acq-model` |
| Acquisition in RTL, no erasure flags, 448 gates | every gate under 4% | missed: worst 4.83% (2.4, +0.3%), 1 gate, 1 of 14 points, bit-exact model equal | `make itr-acq-rtl ITR_RTL_FLAGS=+clean`, `make itrx-acq-sr` |
| Acquisition in RTL, second untouched seed set, no erasure flags | every gate under 4% | missed: worst 4.51% (1.20, −0.3%), 1 gate, 1 of 14 points, bit-exact model equal | `make itr-acq-rtl ITR_RTL_FLAGS=+clean ITR_RTL_SEED_BASE=250000` |
| Acquisition in RTL with the testbench's erasure flags | | worst 4.69% (1.02, −0.3%), 1 gate, 1 point | `make itr-acq-rtl` |
| Frequency re-estimate over the acquisition span, tuning seeds, by a rule committed before the run | lower a band's worst gate by 0.1% | rejected in both gain bands (3.46% to 3.72% and 3.11% to 3.14% at the best gains), not built | `make itr-acq-reest-search` |
| Acquisition, two-reader channel (adjacent tracks in the same format, preamble beside preamble), RTL with the weighted stream, 448 gates per row | every gate under 4%, no slip on the data row | missed at every point: sector row 198 gates over (worst 29.94%), 10 slips; data row 71 gates (worst 31.69%), 1 slip; 271 and 148 gates before; bit-exact model equal | `make itrx-acq-tdmr-rows`, `make itr-acq-rtl-tdmr` |
| Acquisition, TDMR tests' channel, bit-exact model, 448 gates | every gate under 4% | missed at every point: 88 gates with the weighted stream, 155 with both readers summed, 235 with reader 0 | `make itrx-acq-tdmr` |
| Acquisition in RTL, whole sector at 1.02, +0.3% | under 4% | 2.27% over bits 96 to 1,119 | `make test-itr_sector` |
| Preamble estimator against the Cramér-Rao bound | | frequency 1.2 to 1.4 times the bound, phase 1.3 to 1.7 times | `make itr-est-bound` |
| LDPC cycles per iteration | 600 to 800 | 478 (23 x 152), 558 (17 x 152), a stop inside an iteration counted whole | `make test-ldpc_codes` |
| LDPC cycles to convergence | | 2,981 (23 x 152), 4,204 (17 x 152) | `make test-ldpc_codes` |
| Accuracy, whole chain, bit-exact against double precision, 2,000 sectors per point, recommended tracking and acquisition gains in both chains | within 0.25 dB | met: −0.240 dB (23 x 152), +0.121 dB (17 x 152), each within sampling noise of the limit | `make accuracy` (outside CI) |
| Fixed point against double precision, decoder alone, 2,000 frames per point | within 0.25 dB | 0.047 dB (23 x 152), 0.047 dB (17 x 152) | `make model-ldpc-gap` |
| Fixed point against double precision, detector and decoder, first pass, 1,000 sectors per point | within 0.25 dB | 0.034 dB (23 x 152), 0.069 dB (17 x 152) | `make model-chain-gap` |
| Write-read round trip, both codes, ratios 1.02, 1.5 and 2.4 with ±0.3%, 23 and 30 dB | equal to the written data and the model | equal | `make test-rt_write_read`, `test-rt_offset`, `test-rt_noisy`, `test-rt_write_model` |
| TDMR, combined readers against reader 0 alone, 19.5 dB | | both readers `OK` in 3 iterations, reader 0 `ITER` after 20, as the model | `make test-rt_tdmr_combine` |
| TDMR back end, both readers driving timing, 17 dB | | 9 of 12 `OK`, 7 global iterations, no force-end, as the model; 11 of 12 at 22 dB | `make test-rt_tdmr_back_global` |
| Commit in time, 2 engines, 4 slots, 2 recovery slots, bounded environment | | proved, k-induction of length 1 with seven helper invariants | `make proof-sched_live` (in `make formal`) |
| Servo position error against the true offset | test tolerance 0.03 | worst 0.0115 at 22 dB, at most 0.0009 from the exact DFT | `make test-servo_drift`, `make test-servo_offsets` |
| Register map against the documents | every register as documented | 31,347 checks, 0 mismatches | `make test-top_regmap` |
| Full-size SR synthesis, ASAP7 slow corner, 2,778 ps, before placement, each repeated block as one boundary-model cell | no negative slack | every part up to the engine met (rows below); the channel step did not finish in the time run, so no channel total | `make synth` |
| Detector with its lanes and sub-detectors as models, same conditions | no negative slack | +921.2 ps, 1,623,227 cells, 171,430 flops, 257,379 µm², 512 macros | `make synth-det` |
| Sub-detector, same conditions | no negative slack | +1,449.7 ps, 95,103 cells, 14,950 flops, 6 macros | `make synth-det_sub` |
| Slot store, same conditions | no negative slack | +970.5 ps, 201,428 cells, 29,313 flops, 130 macros | `make synth-slot` |
| Engine with its decoder and detector as models, same conditions | no negative slack | +978.9 ps, 2,027,380 cells, 206,197 flops, 367,016 µm², 841 macros | `make synth-engine` |
| LDPC decoder with every RAM port from registers per lane group, same conditions | no negative slack | +1,335.5 ps, 256,357 cells (26,895 flops), 74,111 µm², 231 macros, no net on more than 12 macro pins (95 before) | `make synth-ldpc` |
| Branch-metric lane, same conditions | no negative slack | +942.0 ps, 102,578 cells | `make synth-det_lane` |
| LDPC decoder at its layout size (`Z` 8), same conditions | no negative slack | +1,767.2 ps, 30,004 cells, 4,182 µm² | `make synth-ldpc_small` |
| Timing recovery, SR build, same conditions | no negative slack | +116.2 ps, 108,882 cells | `make synth-itr` |
| Timing recovery, TDMR build, same conditions | no negative slack | missed: −148.7 ps on 26 endpoints (`THRESHOLD` through the detector terms and phase gain to the phase register), 182,908 cells | `make synth-itr_tdmr` |
| Framing, same conditions | no negative slack | +1,205.3 ps, 15,063 cells | `make synth-frame` |
| Servo demodulator, same conditions | no negative slack | +1,104.7 ps, 30,578 cells | `make synth-servo` |
| Commit unit, same conditions | no negative slack | +1,350.6 ps, 14,970 cells | `make synth-commit` |
| Write path, same conditions | no negative slack | +1,660.5 ps, 49,084 cells | `make synth-wpath` |
| Netlists from X, servo, write path and commit | every control output known after reset | met for all three, on the RTL before the decoder and timing recovery changes | `make gate-x-servo`, `make gate-x-wpath`, `make gate-x-commit` (outside CI) |
| Tests on the netlists | tests pass | 9 servo tests on the present servo netlist; 4 write tests and SR round trips on the write path and commit netlists of the earlier RTL | `make gate-servo`, `make gate-wpath`, `make gate-top` (outside CI) |
| Layout, unit by unit, ASAP7, 360 MHz, WC and BC, 62 ps minimum input delay, every target | every net routed, no DRC, no negative slack, both delays on every port | missed: 13 of 22 targets run on the present flow pass (`servo`, `frame`, `commit`, `det_llr`, `read_area`, `recovery`, `itr_track`, `det_fwd`, `det_bwd`, `itr_nco`, `itr_elastic`, `det_sched` and `gates`); the other 9 were not run on it, and 18 modules have no layout target | `make pnr` (outside CI) |
| Layout of the detector's LLR tree, which failed hold repair at the flow's buffer cap | as above | met: 18,462 cells, 7,001 hold buffers, where repair had stopped at 2,435 under the flow's cap, setup +1,047.2 ps (WC), hold +65.7 ps (WC) and +33.0 ps (BC), 0 DRC, 0 antenna | `make pnr-det_llr` (outside CI) |
| Line coverage per unit over 107 of 121 tests | 90% in every unit | met after the written waivers: 98.2% of 3,329 lines before them, branches 95.2% | `make coverage` (outside CI) |
| Functional coverage of the requirements' cases | every bin hit or listed | 89 of 96 bins over two runs (78, then 11 more), the other 7 listed | `make coverage-func` (outside CI) |
| Proofs in CI | pass | 11 proofs, all unbounded except the cover run `ldpc_hazard_cover` (depth 24) | `make formal` |
| Stop-rule proof, outside CI | pass | bounded, depth 32, 1,272 s of processor time | `make formal-long` |
| Mutants, 50 rows of two draws | at most two waived | 41 killed, 9 proved equivalent, none waived | `make mutants` |
| Clean `.ci/run`, empty `HOME`, 8 cores shared with four layout runs | half an hour | missed: 58 min, 12,187 s of processor time; 161 passed and 5 known failures, 50 mutant rows classified, 11 proofs, lint clean; one elaboration ended by the kernel for memory beside the layouts, clean when run again alone | `make ci`, `make elab-tdmr_e4` |
| Clean `.ci/run`, empty `HOME`, 2 cores | under CI's 120-minute limit | missed on the earlier tree: 2 h 02 min 51 s, 14,645 s of processor time; not run again on this tree | `make ci` |

Units are laid out one by one from one config and SDC. The LDPC decoder is
laid out at `Z` 8 and the equalizer FIR at four taps, and the larger units
by their modules. The synthesis specification details synthesis and
layout ("Results", "Channel", "Units"), the reference model specification the
accuracy runs ("Accuracy"), and the testbench specification the coverage and
each proof's time ("Coverage", "Functional coverage", "Proofs").

## Test command

```
make ci
```

`make ci` runs lint (Verilator `-Wall`, slang and Verible formatting), elab
(Yosys on all five builds), formal (SymbiYosys) and one `make test` side by
side. In `make test` the SR and TDMR configurations build first with their
own compile jobs, then the top-level tests, the mutants and the unit tests
run. Every machine runs the same checks, and only the job counts follow
`nproc`. `test` closes with an `N passed, N failed` line, and `make ci` ends
with the wall-clock and processor time of each stage. CI calls it from
`.ci/run`, which installs the Debian packages it needs. The stop-rule proof
runs outside CI (`make formal-long`), and so do the top-level tests of the
size range's corners (`make test-range`). The release notes describe the
run ("Continuous integration").

## Known issues

The main issues are below. The release notes give every known issue with
its reason ("Open items", "Known failing tests" and "Known issues").

- CI took over two hours on a 2-core machine on an earlier tree (2 h 02 min 51 s, 14,645 s of processor time), over CI's 120-minute limit. The present tree took 12,187 s of processor time on 8 cores shared with four layouts and has not run on 2 cores.
- Acquisition misses 4% at one gate of 448 in the model and in RTL; the failing RTL gate is the tail of the preamble fit's frequency error (`test-itr_acq_tail`).
- Two-reader acquisition misses 4% at every point, on the TDMR tests' channel and on the two-reader acquisition channel, and gates slip.
- Timing recovery of the TDMR build misses 360 MHz by 148.7 ps before placement since the weighted two-reader stream was added (+42.8 ps before it).
- `make synth` has not run from start to end on this project's machines (the channel step of the last run did not finish), it was not run at all after the timing loop's tracking filter took its own threshold register (`make synth-itr` gives +116.2 ps on the present RTL), and `make synth-tdmr` and `make synth-range` have not run. The flops saved by the RAM read change are computed, not measured.
- `make pnr` fails. The slot store (99,965 cells and 78 macros at its smallest size), the equalizer's LMS, the detector's branch metric lanes and adaptation gradients, the engine's pass feed and the logic of the large units outside their laid-out modules have no layout target, and the timing recovery's estimator and interpolator were not laid out. `wpath`, `det_adapt_weight`, `ldpc_small`, `regs`, `engine_update`, `eq_fir4`, `cond`, `sched` and `det_feed` were not run on the present flow and its 62 ps minimum input delay; the write path's and the engine update stage's runs were ended by the kernel when the machine ran out of memory in detailed routing.
- The engine's channel LLR and extrinsic stores and the slot store's sample write data drive 48 to 54 macro pins per net.
- `test-eq_lms_joint`, `test-eq_lms_tdmr`, `test-det_adapt_fit`, `test-itr_acq_tail`, `test-itr_tdmr_combine` and `test-rt_range_wide` fail and are listed in `KNOWN_FAIL`.
- Four engines in a global iteration at once is not shown at the design SNR.
- The LDPC stop rule is proved only to depth 32, and commit in time only in a bounded environment.
- 7 of 96 functional cover bins are not hit, and the TDMR tests have not run with coverage.
- Round trips do not compare error energy, gates played in pairs are not compared with the model, and `read_chain` does not model SM2, zone writes during a run, `RESTORE` or recovery commands inside a back-end run.
- The timing tracking detector has its own filter and slicer and still uses erased samples.
- Framing compares the last 32 bits of a sync mark, as its specification says, while the C model compares every bit, so a mark longer than 32 bits with errors in its first bits is not compared with the model.
