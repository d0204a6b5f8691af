# Rabaul-LCC

Rabaul-LCC holds soft-decision decoder IP for a telemetry and telecommand
receiver, written in SystemVerilog for one 80 MHz clock on IHP SG13G2. It has
three blocks.

- The Reed-Solomon decoder (`rbl_lcc_top`, release 1.0) decodes primitive
  length-255 codes over GF(2^8) with the low-complexity Chase algorithm:
  re-encoding and coordinate transformation, unified backward-forward
  interpolation over Gray-ordered test vectors, root-counting polynomial
  selection and full-Chien-search codeword recovery. It takes one symbol of
  eight 5-bit LLRs per AXI4-Stream beat and returns the corrected symbols
  followed by a status beat.
- The telecommand BCH decoder (`rbl_bch_top`) decodes the CCSDS TC (63,56)
  BCH codeblock as a subfield subcode of RS(63,60) over GF(2^6), with
  systematic re-encoding, unified backward-forward interpolation with the
  on-the-fly coordinate transformation, selection of the test vector of
  least soft distance (Chase-2), Chien-search recovery for binary codes and
  detection of the CLTU tail sequence. It takes one octet of eight 5-bit LLRs
  per beat and returns the 7 information octets and a status beat.
- The soft-output Viterbi decoder (`rbl_sova_top`, release 1.0) decodes the CCSDS
  telemetry convolutional code (rate 1/2, K = 7) and its punctured rates 2/3,
  3/4, 5/6 and 7/8 with the two-step soft-output Viterbi algorithm, one
  trellis step per cycle, and gives a signed 5-bit LLR per decoded bit in the
  lane format of the Reed-Solomon block, with node synchronization by slips.

All three have APB4 registers and counters. The Reed-Solomon block is
release 1.0, with later RTL changes in six units (resets for the gate-level
run, the interpolator's copy cycle, the first-beat test of ingest, the shared
stage scheduler of the control unit), each laid out again. The BCH decoder
has its second revision in this state: least-soft-distance selection, tail
detection, control resets and the split of its ingest sorter, laid out whole
again. The
soft-output Viterbi decoder is release 1.0: built at full strength, tested at
its top and unit by unit, covered, proved at a small instance, mutated,
synthesized and checked at gate level. Six of its eight units are laid out
and pass; the layout of `acs` did not finish and that of `delay` fails
global routing. These and the other misses are listed under Known issues. `.ci/run` passes, with the known failures
listed under Known issues. The measured figures, the layout tables and what was run and
what was not are given below.

## Block diagrams

The Reed-Solomon decoder is shown below.

```
             AXI4-Stream in (8 x 5-bit LLR, tag, tlast)
                       |
              +--------v--------+      word slots 0..3
  stage 1     | rbl_ingest      |----> rbl_word_buf (4 x 256x16 SRAM)
              |  rbl_sorter     |         r_e (low byte)     ^   |
              +--------+--------+                            |   |
                       | syndromes, R-bar                    |   |
              +--------v--------+                            |   |
  stage 2     | rbl_reencoder   |---- ehat_e (high byte) ----+   |
              |  rbl_gf_inv     |                                |
              +--------+--------+                                |
                       | points, beta', w                        |
              +--------v--------+     +-------------+            |
  stage 3     | rbl_interp      |---->| rbl_select  |            |
              +--------+--------+     +------+------+            |
                       | w                   | q0, q1, vector    |
              +--------v---------------------v------+            |
  stage 4     | rbl_recover (3 Chien searches,      |<-----------+
              |  case A..D, rbl_gf_inv, phi)        |
              +--------+----------------------------+
                       | c_e, r_e
              +--------v--------+
  stage 4-5   | rbl_outcheck    |----> output buffer (2 x 256x16 SRAM)
              |  syndromes,     |
              |  streamer       |----> AXI4-Stream out (symbols, status)
              +-----------------+
  all stages    rbl_ctrl: rbl_stage_sched, rbl_apb_regs, slot contexts <-- APB4
```

The telecommand BCH decoder is shown below.

```
             AXI4-Stream in (8 x 5-bit LLR per octet, tag, tlast)
                       |
              +--------v--------+      codeblock slots 0..3
  stage 1     | rbl_bch_ingest  |----> rbl_ram_sp x 4 (8 x 40 flops each)
              | rbl_bch_sorter  |         hard bits, reliabilities   |
              |  LFSR           |                                    |
              +--------+--------+                                    |
                       | candidates, LFSR state, r_0..r_2            |
              +--------v----------+                                  |
  stage 2     | rbl_bch_reencoder |                                  |
              +--------+----------+                                  |
                       | phi, beta, flipped values                   |
              +--------v--------+     +----------------+             |
  stage 3     | rbl_bch_interp  |---->| rbl_bch_select |<------------+
              +-----------------+     | evaluator,     |  slot rows  |
                                      | least distance |             |
                                      +-------+--------+             |
                                              | q0, q1, S_F, c_0..c_2|
              +-------------------------------v--------+             |
  stage 4     | rbl_bch_recover (Chien search, eq. 2,  |<------------+
              |  tail distance)                        |
              +-------------------+--------------------+
                                  | octet rows of c and r
              +-------------------v---+
  stage 4-5   | rbl_bch_outcheck      |----> AXI4-Stream out (7 octets, status)
              |  remainder, limits,   |
              |  tail verdict,        |
              |  2 output slots, skid |
              +-----------------------+
  all stages    rbl_bch_ctrl: rbl_stage_sched, rbl_bch_regs, contexts <-- APB4
```

The soft-output Viterbi decoder is shown below.

```
             AXI4-Stream in (2 x 5-bit LLR per beat, tlast)
                       |
              +--------v--------+  credit <---------------------------+
              | rbl_sova_ingest |  depuncturing, slips, flush,       |
              +--+-----------+--+  branch metrics                    |
                 |           | hard decisions, epoch                 |
              +--v--------+  |                                       |
              | rbl_sova_ |  |                                       |
              | acs       |  |  64 states, best-state tree           |
              +--+-----+--+  |                                       |
      decisions  |     | decisions, metric differences               |
        +--------v--+  +---v-------------+                           |
        | rbl_sova_ |  | rbl_sova_delay  |  10 x 64x64 SRAM          |
        | survivor  |  | (rbl_ram_sp)    |  (2 steps per row)        |
        +--+-----+--+  +---+-------------+                           |
   ML bits |     |         | delayed decisions, differences          |
        +--v---+ |     +---v-------------+                           |
        | rbl_ | +---->| rbl_sova_update |  register exchange of U,  |
        | sova_|       +---+-------------+  reliability unit         |
        | sync |           | ML bit, reliability                     |
        +--+---+       +---v-------------+                           |
     slips |           | rbl_sova_output |  OUT_GAIN, FIFO, packing -+
      to ingest        +---+-------------+
                           |
             AXI4-Stream out (8 x 5-bit LLR per beat, valid count, tlast)

  all units     rbl_sova_ctrl: rbl_apb_slave, rbl_counter_bank, settings banks <-- APB4
```

## Features

Reed-Solomon decoder:

- Two builds from one RTL top (`rtl/rbl_lcc_top.sv`): `rbl_lcc_255_239`
  (NSYM 16, up to 8 test vectors, one word per 384 cycles) and
  `rbl_lcc_255_223` (NSYM 32, up to 16 test vectors, one word per 1,024
  cycles). FIELD_POLY, FCR and TAG_W are build parameters. The tests run
  FIELD_POLY 0x11D, 0x12B and 0x187, FCR 0, 1, 5 and 7, and TAG_W 8 only.
- Shortened lengths N_s from NSYM+1 to 255, with pads that never enter the
  unreliable set, and ETA from 0 to ETA_MAX, both sampled per frame.
- Length errors (early and late tlast) are completed or dropped and flagged.
- o_s_axis_tready comes from a register, gated only by reset, and never
  depends on the beat on the port. The output stream is driven from its
  skid buffer registers.
- LLRs are expected at 2.5 quantizer steps per natural LLR unit
  (`doc/interface.rst`, section 2).
- Syndrome check of every output word with fallback to the hard decisions.
- Wrapping 32-bit counters with a one-cycle snapshot.
- One clock, one synchronous active-low reset, SRAM macros behind
  `rbl_ram_sp`.

Telecommand BCH decoder:

- The CCSDS TC (63,56) codeblock with complemented parity and the filler
  bit, one codeblock per 256 cycles (20 Mbit/s of channel bits), up to 16
  test vectors (ETA 0 to 4).
- A vector qualifies by the decoding condition of the RS(63,60) view (two
  interpolation weights that differ and a nonzero constant coefficient of
  q1). A candidate evaluator in stage 3 computes every qualifying vector's
  codeword and its soft distance to the hard decisions, and the vector of
  least distance is selected, ties to the earlier vector in Gray order
  (`doc/bch_specification.rst`, section 3.6). Each further flip therefore
  buys coding gain, 1.50 dB over the CCSDS error-correcting mode at ETA 4.
- Tail-sequence detection: recovery sums the soft distance to the CCSDS
  tail sequence, filler included, and a codeblock closer to the tail than
  to its best candidate, or with no qualifying vector and a tail distance at
  most TAIL_LIMIT, is output as its hard decisions with the tail flag.
- A status beat with success, fallback reason, tail, length error, selected
  vector, change count, soft distance and the filler bit.
- Early and late tlast are filled or dropped and flagged, and completion is
  paced as in the Reed-Solomon block, with tready from a register.
- LLRs are expected at 1.5 quantizer steps per natural LLR unit
  (`doc/bch_specification.rst`, section 6).
- No SRAM macro. The four codeblock slots are `rbl_ram_sp` arrays built from
  flops.
- Shared with the Reed-Solomon block: the width-generic field functions
  (`rbl_gf_pkg`), the slot scheduler with its four named stages
  (`rbl_slot_sched`, `rbl_stage_sched`), the APB4 slave and counter bank
  (`rbl_apb_slave`, `rbl_counter_bank`), the Chien cell, the RAM wrapper,
  the testbench's bus models, reset and register tasks, and the test runner.

Soft-output Viterbi decoder:

- The CCSDS convolutional code, rate 1/2, K = 7, G1 = 171, G2 = 133 (octal),
  with the G2 inversion of the recommendation at rate 1/2 (register
  G2_INVERT), and the punctured rates 2/3, 3/4, 5/6 and 7/8 with the
  recommendation's patterns, selected per stream.
- Two-step SOVA: register-exchange survivor memory of depth L = 64, modulo
  path metrics, a pipelined best-state tree, a delay line of decisions and
  metric differences in ten 64 x 64 SRAM macros (two steps per row, read and
  write on alternate steps), and a reliability update over U = 32 steps.
- One trellis step per cycle (80 Mbit/s of decoded bits) at every rate,
  checked by `make test` at all five rates with the sink ready on 25% of
  cycles, two symbols per input beat, eight LLRs per output beat with the
  valid count in tuser.
- Streams end with a flush of L + U + 2 steps, so a stream of N steps gives
  exactly N LLRs. Backpressure is taken by credit on the output FIFO of 128
  LLRs, and tready comes from a register.
- Node synchronization: the ML bits are re-encoded and compared with the
  hard decisions over windows of LOCK_WINDOW positions, and a loss slips the
  symbol stream by one symbol, automatically or by a register write.
- Wrapping 32-bit counters of beats, bits, streams, disagreements, slips and
  losses of lock, with the shared snapshot.
- K, L, U and the widths are parameters, so the unit tests run small
  instances.

The Reed-Solomon block is specified in `doc/specification.rst` and
`doc/interface.rst`, the BCH decoder in `doc/bch_specification.rst` and
`doc/bch_interface.rst`, and the soft-output Viterbi decoder in
`doc/sova_specification.rst` and `doc/sova_interface.rst`. The design review
of all three is in `doc/design_review.rst` and the verification plan in
`doc/verification.rst`. Software sees the blocks through
`sw/rbl_lcc_regs.h`, `sw/rbl_bch_regs.h` and `sw/rbl_sova_regs.h`.

## Use

The tools are Verilator 5.052, slang, Verible (verible-verilog-format),
Yosys with read_slang, SymbiYosys, eqy (for `dv/mutants/prove.sh`), Icarus
Verilog and Python 3 with numpy, galois, reedsolo and pytest. The OpenROAD
flow scripts with the IHP SG13G2 PDK (`FLOW_HOME`, `PDK_ROOT`) are needed for
`make synth`, `make synth-bch`, `make synth-sova`, `make pnr`,
`make pnr-bch`, `make pnr-sova`, `make gls`, `make gls-bch` and
`make gls-sova`. `make test` also needs Icarus and `PDK_ROOT`, because its RAM
wrapper check compares `rbl_ram_sp` with the macro's own Verilog model.

| Target | What it runs |
|---|---|
| `make lint` | the Verible format check of every file of `rtl/`, then Verilator -Wall and slang on both Reed-Solomon builds, the BCH decoder and the soft-output Viterbi decoder |
| `make format` | verible-verilog-format over `rtl/` with the flags that `make lint` checks |
| `make elab` | Yosys elaboration of both builds and the other two blocks, failing on latches, loops, undriven or multiply driven nets |
| `make test` | model self-checks, unit testbenches, every top-level case in `dv/tests/cases/` of the three blocks, coding-gain checks |
| `make formal` | SymbiYosys proofs of the slot scheduler and of the soft-output Viterbi decoder's FIFO, credit, flush, drain, LLR count and order at a small instance, then a random Verilator run of that harness's properties |
| `make coverage` | line and branch coverage of `rtl/` over every top-level case of the three blocks, per block, and the cover points of each test plan |
| `make mutants` | the 97 one-line RTL faults of `dv/mutants/mutants.tsv` (deliberate test bugs), 30 for the Reed-Solomon block, 37 for the BCH decoder and 30 for the soft-output Viterbi decoder, each applied to a copy and run against its test |
| `make gain` | coding-gain checks of the Reed-Solomon model alone |
| `make sweep`, `make scale` | the Reed-Solomon SNR and LLR scaling sweeps (outside CI) |
| `make bch-sweep` | the Eb/N0 of 1% codeblock failures of the BCH decoder in each mode, 20,000 codeblocks per point (outside CI) |
| `make bch-scale`, `make bch-soft-limit` | the BCH LLR scaling sweep and the SOFT_LIMIT reset sweep (outside CI) |
| `make bch-tail` | tail detection of the BCH decoder, 20,000 noisy tails and 20,000 valid codeblocks, which also picks TAIL_LIMIT (outside CI) |
| `make sova-sweep`, `make sova-scale` | the Eb/N0 of bit error rate 10^-4 of the full-traceback Viterbi decoder at rates 1/2 and 7/8, and the soft-output Viterbi model's input LLR scaling (outside CI) |
| `make sova-sync`, `make sova-depth` | the node synchronizer's lock trials and locked run, and the survivor depth against L = U = 128 (outside CI) |
| `make sova-chain`, `make sova-chain-gain` | RS(255,223) at interleaving depth 4 over the convolutional code and the SOVA model, LCC at ETA 4 on the LLRs against hard decoding of the signs, and the choice of OUT_GAIN, DIFF_SHIFT and DIFF_W (outside CI) |
| `make synth` | OpenROAD-flow-scripts synthesis of both Reed-Solomon builds, setup slack, and a failing check for any path from the input stream's payload to its tready or from the output stream's tready to its outputs (outside CI) |
| `make synth-bch`, `make synth-sova` | the same for the BCH decoder and the soft-output Viterbi decoder (outside CI) |
| `make pnr` | layout of every unit of both Reed-Solomon builds, unit by unit, with `syn/pnr_report.py` checking each run; `make -j N pnr` runs N units at once, `make pnr-UNIT-BUILD` one (outside CI) |
| `make pnr-bch` | layout of the BCH decoder whole, checked by `syn/pnr_report.py` (outside CI) |
| `make pnr-sova` | layout of every unit of the soft-output Viterbi decoder, unit by unit, checked by `syn/pnr_report.py`; `make -j N pnr-sova` runs N units at once, `make pnr-sova-UNIT` one (outside CI) |
| `make gls` | the synthesized RS(255,239) netlist in Icarus from an unknown start, on the case `lcc_255_239_gls` (outside CI, after `make synth`) |
| `make gls-bch` | the synthesized BCH netlist in Icarus from an unknown start, on the case `bch_gls` (outside CI, after `make synth-bch`) |
| `make gls-sova` | the synthesized soft-output Viterbi netlist in Icarus from an unknown start, on the case `sova_lengths` (outside CI, after `make synth-sova`) |

CI runs `.ci/run`, which installs the Python packages and ccache and calls
`make lint`, `make elab`, `make formal`, `make test`, `make coverage` and
`make mutants`, printing the wall and processor time of each. The test
command is `make test`. The model's stimulus and expected files are kept in
`build/gen` under a hash of the case and the model sources, so coverage and
mutants reuse those of `make test`. `make test`, `make coverage` and
`make mutants` run one job per usable core by default (`TEST_ARGS=--jobs=N`,
`COVERAGE_ARGS=--jobs=N`). `python3 dv/run_tests.py --block bch` runs the
cases and checks of one block.

## Measured results

Every figure below names the make target that measured it. Cycle counts
come from simulation and do not depend on the machine.

### Reed-Solomon decoder

The figures of the Reed-Solomon block are given below.

| Figure | RS(255,239) | RS(255,223) | Target | Measured by |
|---|---|---|---|---|
| Top-level cases with every output word bit-exact to the model | 42 of 42 | 41 of 41 | every word | `make test` (`lcc_*`) |
| Output period, input always valid, random sink ready 75% / 40% | 360 cycles | 961 cycles | 384 / 1,024 | `make test` (`*_throughput`, `*_rate_interp`) |
| Largest last-in to last-out latency, every case but `*_sink_toggle`, words in flight through a full sink stall left out | 1,461 cycles | 3,045 cycles | 1,536 / 4,096 | `make test` (`*_early_full`) |
| Interpolation and selection, error-free word at ETA_MAX | 286 cycles | 806 cycles | stage budget 340 / 960 | `make test` (`*_clean_eta_max`) |
| Re-encoder, every word | 108 cycles | 332 cycles | stage budget 200 / 500 | `make test` (assertion `a_latency` of `rbl_reencoder` on every word of every case) |
| Words with some vector at most t errors that are corrected (10,002 model words) | 100% | 100% | 99% | `make test` (`gain_correction_*`) |
| Fixed-point / floating-point frame failures, 5,000 frames at 1% floating FER, 2.5 LLR steps per natural unit | 40 / 36 | 69 / 64 | within 10% | `make test` (`gain_fixed_point_*`) |
| Line and branch coverage of the block's RTL (156 points excluded with reasons, most of them the support logic of assertions; 98.7% without) | 100%, 100% | | 90% | `make coverage` |
| Cover points of the test plan hit | 18 of 18 | 18 of 18 | all | `make coverage` |
| Mutants killed (deliberate test bugs applied to a copy) | 29 of 30 killed, and m29 marked equivalent in the table | | | `make mutants` |
| Slot scheduler proofs (ordering, ownership, nothing lost, every word freed within 28 cycles under the stated environment) | unbounded, pass | | | `make formal` |
| Cells after synthesis, the six SRAM macros included | 78,362 | 113,094 | | `make synth` |
| Area after synthesis, SRAM macros included | 1.12 mm2 | 1.56 mm2 | | `make synth` |
| Worst setup slack at the slow corner, before placement | +3.32 ns | +3.09 ns | >= 0 at 80 MHz | `make synth` |
| Paths from the input stream's payload to its tready, from the output stream's tready to its outputs | none | none | none | `make synth` |
| Gate-level run of the synthesized netlist, case `lcc_255_239_gls` (5 words, 6,163 cycles) | pass: both passes bit-exact, from the start from X and after a second reset, 0 unknown bits | | bit-exact, control outputs known | `make gls` |

The latency bound holds while the sink is ready on a random 75% (RS(255,239))
or 40% (RS(255,223)) of cycles, as the specification states in section 5.
The cases `*_sink_toggle` hold the sink ready on every other cycle, below
the rated 75% of RS(255,239), and their latency (2,305 and 2,604 cycles) is
not checked against the bound. The cases `*_sink_stall` and `*_early_full`
stop the sink for 1,500 to 4,000 cycles, and the 8 or 10 words in flight
through the stall wait it out. Their latency is printed but not checked
against the bound (up to 2,456 and 5,716 cycles in `*_sink_stall`, 4,305
and 10,267 in `*_early_full`). The mutant m29 survives its test, and
`dv/mutants/prove.sh m29` proves it equivalent with eqy, which `make mutants`
does not run. The proof was run by hand for NSYM 16 and NSYM 32.

The cells grew from 77,107 and 110,313 in release 1.0, by the resets that
the gate-level run needs and the APB slave and counter bank shared with the
BCH decoder. The synthesis slack is taken on the netlist before placement,
with no wire parasitics and with the reset paths into registers excluded, so
it is an early figure.

The block expects its LLRs at 2.5 steps per natural LLR unit. `make scale`
chose this scaling from the candidates below by the fewest fixed-point frame
failures summed over both builds, which are 455 at 2.5, 458 at 3.0 and 474 at
2.0. It decodes 20,000 frames per build from seed 5381 at the 1% floating-point
Eb/N0 (6.35 dB and 5.70 dB) with every candidate, and the floating-point model
fails 0.895% and 1.380% of the same frames. The first sweep ended at 2.0 and
had its fewest failures there, on the edge of the grid, so the grid was
extended by 2.5, 3.0 and 4.0 and the sweep was run again. The fixed-point
frame error rates of that second run are given in the table below.

| LLR steps per natural unit | RS(255,239) | RS(255,223) |
|---|---|---|
| 0.25 | 12.580% | 34.320% |
| 0.375 | 3.425% | 8.150% |
| 0.5 | 1.965% | 3.830% |
| 0.625 | 1.495% | 2.565% |
| 0.75 | 1.250% | 2.000% |
| 1.0 | 1.060% | 1.575% |
| 1.5 | 0.990% | 1.430% |
| 2.0 | 0.925% | 1.445% |
| 2.5 | 0.905% | 1.370% |
| 3.0 | 0.920% | 1.370% |
| 4.0 | 0.940% | 1.460% |

### Telecommand BCH decoder

The figures of the BCH decoder are given below.

| Figure | Value | Target | Measured by |
|---|---|---|---|
| Top-level cases with every output beat bit-exact to the model | 48 of 49 (`bch_fallback_remainder` cannot be generated, see Known issues) | every beat | `make test` (`bch_*`) |
| Codeblocks checked, each equal to the model and to the testbench's own brute-force Chase-2 decoder | 965 (831 successes, 98 fallbacks, 36 tails) | every codeblock | `make test` (`bch_*`) |
| Output period, source always valid, random sink ready 25% | 239.9 cycles | 256 | `make test` (`bch_throughput`) |
| Output period, source one beat every 32 cycles, random sink ready 25% | 256.4 cycles, no beat held behind the source's schedule | 256 | `make test` (`bch_latency`) |
| Largest latency, last beat in to status beat, random sink ready 25% | 322 cycles (495 after an early tlast whose completion was pending) | 1,024 | `make test` (`bch_latency`, `bch_len_early`) |
| Interpolation and selection with the candidate evaluator, ETA 4, every candidate in S | 174 cycles | 220 | `make test` (`unit_bch_interp`) |
| Ingest after its last row, re-encoder, recovery and output check, every codeblock of every case | exactly 3 and 5 cycles, and within 80 cycles (68 by design, `doc/bch_specification.rst` section 5) | 8, 32, 80 | `make test` (assertions `a_done_tail` and `a_done_on_time` of `rbl_bch_ingest`, `a_done_latency` of `rbl_bch_reencoder`, the budget assertion of `rbl_bch_outcheck`) |
| Vector qualification and soft distance of every qualifying vector equal to the model (unit test, ETA 0 to 4) | 20,247 vectors of 2,931 codeblocks, 0 errors | every vector | `make test` (`unit_bch_interp`) |
| Codeblocks that decode to the brute-force Chase-2 pick, least soft distance over the vectors within one bit of a codeword, ties to the earlier vector (10,002 model codeblocks, limits open) | 10,002 of 10,002 | 99% | `make test` (`gain_correction_bch`) |
| Fixed-point / floating-point codeblock failures, 5,000 codeblocks at 5.0 dB | 41 / 38 | within 10% | `make test` (`gain_fixed_point_bch`) |
| Eb/N0 at 1% codeblock failures, CCSDS error-correcting mode (ETA 0, CHANGE_LIMIT 1, SOFT_LIMIT 1023) | 6.55 dB | | `make bch-sweep` |
| Eb/N0 at 1% codeblock failures with the reset limits, ETA 1, 2, 3, 4 | 5.85, 5.35, 5.15, 5.05 dB | each ETA from 2 below the one before | `make bch-sweep` |
| Coding gain of ETA 4 over the CCSDS error-correcting mode at 1% | 1.50 dB | at least 1.0 dB | `make bch-sweep` |
| Noisy tail sequences reported as tails at 5.0 dB, 20,000, CCSDS error-correcting mode / ETA 4 with the reset limits | 99.955% / 99.880% | 99.9% | `make bch-tail` |
| Valid codeblocks reported as tails at 5.0 dB, 20,000, both settings | 0 / 0 | 0 | `make bch-tail` |
| Random-LLR codeblocks accepted at the reset SOFT_LIMIT of 13 (100,000) | 99.99% | reported | `make bch-soft-limit` |
| Line and branch coverage of the block's RTL (187 points excluded with reasons; 95.8% without) | 100%, 100% | 90% | `make coverage` |
| Cover points of the test plan hit, with the new points for selection rank, ties and tails | 41 of 41 | all | `make coverage` |
| Mutants killed (deliberate test bugs applied to a copy) | 32 of 37 killed, 5 proved equivalent (m35 left with its line, m98 to m105 drawn for revision 2) | | `make mutants` |
| Slot scheduler proofs, at the 4 stages and 4 slots of `rbl_bch_ctrl` | unbounded, pass | | `make formal` |
| Cells after synthesis (4,219 flip-flops, no SRAM macro) | 35,536 | | `make synth-bch` |
| Area after synthesis | 0.52 mm2 | | `make synth-bch` |
| Worst setup slack at the slow corner, before placement | +3.46 ns | >= 0 at 80 MHz | `make synth-bch` |
| Paths from the input stream's payload to its tready, from the output stream's tready to its outputs | none | none | `make synth-bch` |
| Layout of the whole block at 12.5 ns: every net routed, router DRC violations, worst setup and hold slack at the slow and fast corners | pass: 0 DRC, setup +2.573 / +5.150 ns, hold +0.463 / +0.164 ns | routed, 0, >= 0 | `make pnr-bch` |
| Gate-level run of the synthesized netlist, case `bch_gls` (7 codeblocks, 56 beats, 1,704 cycles) | pass: bit-exact in the first pass from X, control outputs known in every cycle after reset, counters equal | bit-exact | `make gls-bch` |

A codeblock fails in the coding-gain figures when its 56 information bits
differ from those sent, or its status is a fallback or a tail. Eb/N0 is per
information bit at the rate 56/64, because the filler is sent. The sweep
decodes 20,000 codeblocks per point from seed 2281, and the operating Eb/N0
of 5.0 dB is where the floating-point model fails 1% at ETA 4 with open
limits. The LLR scaling, the SOFT_LIMIT and TAIL_LIMIT reset values and what
they cost are given in `doc/bch_specification.rst`, section 6
(`make bch-scale`, `make bch-soft-limit`, `make bch-tail`). The scale sweep
picked 1.5 steps per natural unit in a run that started while the model
still held 4.0, so its last line reports that the committed value differs.
It was not run again with 1.5 committed.

### Soft-output Viterbi decoder

The figures of the soft-output Viterbi decoder are given below.

| Figure | Value | Target | Measured by |
|---|---|---|---|
| Top-level cases with every output beat bit-exact to the model | 44 of 44 | every beat | `make test` (`sova_*`) |
| Cycles from a stream's first beat to its tlast beat for N steps and S slips, source always valid, random sink ready 25%, 14 streams of 776 to 5,000 steps at the five rates | N at rate 1/2 (N + 1 with 2 slips), N - 3 to N - 1 at 2/3, 3/4, 5/6 and 7/8, least margin 2 cycles | at most N + 2 + S (1 step per cycle) | `make test` (`sova_random_r0`, `sova_throughput`, `sova_random_r4`, `sova_lock_loss`) |
| Largest latency, last symbol of a step to its LLR, source valid and sink ready every cycle | 117 cycles | 128 (L + U + 32) | `make test` (`sova_*` without backpressure) |
| Last LLR after the tlast beat, sink ready every cycle | at most 110 cycles | 160 (L + U + 64) | `make test` |
| LLR signs equal to the full-traceback Viterbi decoder, 10^6 bits at its 10^-4 Eb/N0 (3.45 dB at rate 1/2, 5.35 dB at 7/8), seed 7411 | 99.998% and 99.964% | 99.9% | `make test` (`gain_agreement_sova`) |
| Fixed-point / floating-point bit errors on the same 10^6 bits, rate 1/2 and 7/8 | 72 / 61 and 494 / 399 | within 10% | `make test` (`gain_fixed_point_sova`, known failure) |
| Survivor memory and update against the model, L 64 / U 32 and L 8 / U 8, steps every cycle and with gaps, resets | 74,356 checks, 0 failed | | `make test` (`unit_sova_update`) |
| ACS and best-state tree against a reference, K 7 and K 4 | 20,156 steps each, 0 errors | | `make test` (`unit_sova_acs`) |
| Delay-line macro model against the macro's Verilog model | equal on every cycle | | `make test` (`unit_ram`) |
| Eb/N0 of 1% RS(255,223) codeword failures, depth 4, rate 1/2: LCC at ETA 4 on the LLRs / hard decoding of the signs (8,192 codewords a point) | 2.22 / 2.24 dB | LCC below hard | `make sova-chain` |
| LCC failures on 16,384 codewords at 2.29 dB: DIFF_SHIFT 1 with OUT_GAIN 8 or more / DIFF_SHIFT 2 with OUT_GAIN 16, the setting before the choice | 46 / 219 | fewest | `make sova-chain-gain` |
| Node synchronization, rate 1/2 at 3.45 dB: trials locked within 8 lock times a phase, at LOCK_WINDOW 256 and 32 / losses of lock in 10^6 locked steps | 200 of 200 each / 0 | all / 0 | `make sova-sync` |
| Node synchronization, rate 7/8 at 5.35 dB, LOCK_WINDOW 1024 / 32 | 800 of 800, 0 losses / 682 of 800, 23 losses | all / 0 | `make sova-sync` |
| Eb/N0 loss at the 10^-4 point, L = 64 and U = 32 against L = U = 128, rate 1/2 / 7/8 | 0.00 / 0.25 dB (95%: 0.15 .. 0.59) | reported | `make sova-depth` |
| SymbiYosys proofs at K 3, L 8, U 8, FIFO 8: step pipe, FIFO bound and LLRs never ahead of steps, credit wait at most 9 cycles | k-induction, depth 2, 4 and 11, pass | | `make formal` |
| SymbiYosys proofs at the same instance: a step or a credit wait in every flush cycle and at most 22 flush steps, exactly the owed LLRs on each tlast beat, drain of 9 cycles, last LLR within 80 cycles (L + U + 64) of tlast with the sink always ready, quiet drain, lane and value of every LLR from the FIFO input to the port | k-induction, depth 3, 2, 2, 73, 42 and 2, pass | | `make formal` |
| Mutants killed (deliberate test bugs applied to a copy) | 25 of 30 killed, 3 proved equivalent with eqy, 2 waived (equal by an SBY miter) | | `make mutants` |
| Cells after synthesis, the ten SRAM macros and 10,300 flip-flops included | 135,007 | | `make synth-sova` |
| Area after synthesis, SRAM macros included | 2.30 mm2 | | `make synth-sova` |
| Worst setup slack at the slow corner, before placement | +4.65 ns | >= 0 at 80 MHz | `make synth-sova` |
| Paths from the input stream's payload to its tready, from the output stream's tready to its outputs | none | none | `make synth-sova` |
| Line and branch coverage over the top-level cases, 100 points excluded with reasons (93 of them assertion support logic; 98.5% without exclusions) | 100% and 100% | 90% | `make coverage` |
| Cover points of the test plan hit | 71 of 71 | all | `make coverage` |
| Gate-level run of the synthesized netlist from X, case `sova_lengths` (15 streams at the five rates, 57 beats, 2,024 cycles): control outputs known after reset, beats, counters, shadows and STATUS | bit-exact in the first pass | bit-exact | `make gls-sova` |

The model's input LLRs are quantized at 1.5 steps per natural LLR unit
(`make sova-scale`). In the synthesis of the block before DIFF_SHIFT
changed, 70,046 of the 138,083 cells were buffers (`sg13g2_buf_*` in the
synthesis statistics), which have not been traced to their nets. The block
is above the 40,000 cells up to which a block is laid out whole, so it is
laid out unit by unit (Layout).

## Layout

### Reed-Solomon decoder

The whole block is 78,000 and 113,000 cells after synthesis, above the
40,000 up to which a block is laid out whole, so `make pnr` lays out every
unit that `rbl_lcc_top` instantiates on its own, from one flow setup
(`syn/config.mk`) and one SDC (`syn/constraint.sdc`). Ports of the block keep
its budget of 3.0 ns (0.5 ns minimum). A port between units takes half the
clock period on each side, referred to the clock at a register of the unit,
so a path across a boundary meets the clock whenever both units meet theirs.
Three port groups split differently, as the SDC states: the configuration
registers and the output slot flag leave flops or a short decode (2.5 and
3.0 ns to the sender), and the word buffer's read data leaves the SRAM macro
late (9.0 ns to the sender). The units with SRAM macros have a fixed die and
macro placement (`syn/macro_place.tcl`) and Metal5 stripes over the macros'
Metal4 rails (`syn/pdn.tcl`). Every run is checked by `syn/pnr_report.py`,
which reads the flow's reports and times the routed design at both corners
with its parasitics. A unit passes with every net routed, no router DRC
violation and no negative setup or hold slack at the slow (1.08 V) and fast
(1.32 V) corners at 12.5 ns. The results are given below, one row per unit
and build, each from `make pnr-UNIT-BUILD`. The column RTL says whether the
run laid out the RTL of this state or that of release 1.0.

| Unit | Build | RTL | Cells | Area (um2) | Setup slow (ns) | Setup fast (ns) | Hold slow (ns) | Hold fast (ns) | DRC | Routed | Result |
|---|---|---|---|---|---|---|---|---|---|---|---|
| ctrl | 255_239 | this | 4,154 | 64,221 | +0.956 | +1.719 | +0.410 | +0.181 | 0 | yes | pass |
| ctrl | 255_223 | this | 4,222 | 64,749 | +1.026 | +1.745 | +0.389 | +0.182 | 0 | yes | pass |
| ingest | 255_239 | this | 4,155 | 65,776 | +1.897 | +2.578 | +0.284 | +0.156 | 0 | yes | pass |
| ingest | 255_223 | this | 7,107 | 115,477 | +2.148 | +2.706 | +0.231 | +0.155 | 0 | yes | pass |
| interp | 255_239 | this | 19,356 | 280,367 | +2.267 | +4.503 | +0.482 | +0.166 | 0 | yes | pass |
| interp | 255_223 | this | 27,032 | 411,974 | +1.762 | +4.341 | +0.422 | +0.150 | 0 | yes | pass |
| outcheck | 255_239 | this | 2,866 | 98,700 | +1.626 | +2.299 | +0.476 | +0.165 | 0 | yes | pass |
| outcheck | 255_223 | this | 4,306 | 118,189 | +1.743 | +2.355 | +0.442 | +0.150 | 0 | yes | pass |
| recover | 255_239 | this | 4,756 | 75,508 | +2.306 | +2.861 | +0.500 | +0.172 | 0 | yes | pass |
| recover | 255_223 | this | 7,518 | 116,254 | +2.302 | +2.867 | +0.306 | +0.186 | 0 | yes | pass |
| reencoder | 255_239 | 1.0 | 13,503 | 180,115 | +1.575 | +4.217 | +0.350 | +0.107 | 0 | yes | pass |
| reencoder | 255_223 | 1.0 | 21,523 | 289,339 | +2.441 | +4.583 | +0.459 | +0.168 | 0 | yes | pass |
| select | 255_239 | this | 6,537 | 102,446 | +2.866 | +4.734 | +0.403 | +0.177 | 0 | yes | pass |
| select | 255_223 | this | 9,885 | 162,458 | +2.756 | +4.728 | +0.462 | +0.160 | 0 | yes | pass |
| word_buf | 255_239 | 1.0 | 694 | 120,080 | +2.369 | +4.436 | +0.521 | +0.203 | 0 | yes | pass |
| word_buf | 255_223 | 1.0 | 694 | 120,080 | +2.369 | +4.436 | +0.521 | +0.203 | 0 | yes | pass |

Cells count the standard cells after routing, hold buffers included and
fill cells left out, and the area includes the SRAM macros. The RTL of
`rbl_ingest`, `rbl_interp` (with `rbl_interp_stream`), `rbl_outcheck`,
`rbl_recover` and `rbl_select` changed in this state (resets for the
gate-level run, the interpolator's copy cycle, the countdown-only first-beat
test of ingest). This state laid out every changed unit of both builds
again, and all ten pass. The control unit now wraps the slot scheduler in
the stage scheduler that it shares with the BCH decoder, shown equal to the
old control unit by an unbounded SymbiYosys miter at the RS(255,239)
parameters, and both builds of `ctrl` were laid out again on this RTL and
pass. Nine of these runs laid out the RTL before it was formatted with
Verible, before an elaboration check of `rbl_outcheck` was split in two
constants and before an assertion was added to `rbl_lcc_top`, none of which
becomes logic. The run of `interp` of RS(255,239) laid out the Reed-Solomon
RTL of this state, and its worst setup path went from +1.081 ns in release
1.0 to +2.267 ns. The countdown-only first-beat test took the worst path of
`ingest` of RS(255,239) from +0.384 ns to +1.897 ns. The
units `reencoder` and `word_buf` changed only in their formatting and in
assertions, and the RAM wrapper of `word_buf` now selects its macro by its
size in a generate branch, which adds a level to the macro's instance name.

The first run of `word_buf` in release 1.0 missed setup by 0.11 ns at the
slow corner on its read data, which leaves the macro 5.0 ns after the clock
and then passes a 4-to-1 multiplexer. Its boundary budget then moved to the
SRAM side, because `rbl_recover` registers that data as it arrives, and the
second run passed. `rbl_word_buf` has no build parameters, so its 255_223
run lays out the same netlist. The pins of `ingest` sit on the north and
south edges, away from the VDD via stacks where the Metal1 rails meet the
core ring (`syn/config.mk`). `select` of RS(255,223) is laid out at 30%
utilization and a placement density of 0.45 (`syn/config.mk`), the other
units without SRAM macros at 40% and 0.60.

The larger units of release 1.0 needed many passes of the detailed router,
and their first runs were stopped while it was still working. For these
units, the layout in the table took the placement and global route of the
last stopped run and ran detailed routing again to the end. The router's
violation count after each pass is given below. A run that reaches zero then
repairs antennas and routes the repaired nets again, which gives the second
group of counts. The layout of `interp` of RS(255,239) of this RTL ran to the
end in one run, in 48 minutes on 6 cores, and its counts are given too.

| Unit | Build | Router violations after each pass |
|---|---|---|
| interp | 255_239 | 13,027, 6,956, 6,632, 512, 0, then 13, 1, 0 |
| interp (this RTL, one run) | 255_239 | 13,293, 7,137, 6,556, 513, 0, then 172, 18, 6, 1, 1, 0 |
| interp | 255_223 | 18,842, 9,574, 8,734, 798, 16, 0, then 223, 33, 10, 0 |
| reencoder | 255_239 | 10,328, 5,923, 5,461, 461, 13, 1, 1, 1, 1, 0, then 10, 0 |
| reencoder | 255_223 | 17,091, 9,866, 8,994, 897, 19, 0, then 102, 6, 14, 0 |
| select | 255_223 | 7,594, 4,121, 3,688, 313, 3, 1, 1, 0, then 58, 12, 7, 0 |

In release 1.0 the worst setup path of `interp` of RS(255,223), +0.029 ns at
the slow corner, ran from the boundary input i_start through the buffer tree
that fanned it out to the result registers. i_start now loads only the
control state, and the word inputs are copied in the next cycle, which
gives +1.762 ns in the layout of this RTL.

### Telecommand BCH decoder

The BCH decoder is 35,500 cells after synthesis, so `make pnr-bch` lays it
out whole from the same flow setup and SDC, with the block's port budget of
3.0 ns on every port and at 40% utilization. The run of revision 2 passed,
as given below, and the first release's run is kept for comparison.

| Block | RTL | Cells | Area (um2) | Setup slow (ns) | Setup fast (ns) | Hold slow (ns) | Hold fast (ns) | DRC | Routed | Result |
|---|---|---|---|---|---|---|---|---|---|---|
| bch | revision 2 | 37,973 | 579,160 | +2.573 | +5.150 | +0.463 | +0.164 | 0 | yes | pass |
| bch | first release | 32,794 | 500,640 | +2.868 | +4.898 | +0.516 | +0.181 | 0 | yes | pass |

The detailed router's violation count after each pass was 19,420, 11,592,
10,990, 654, 17 and 0, then 191, 32, 27 and 0 after the antenna repair (the
first release: 19,267, 9,680, 8,906, 347, 1 and 0, then 206, 17, 24 and 0).
The run of revision 2 laid out the RTL of this state before one assertion
constant of `rbl_bch_interp` changed, which synthesis does not read.

### Soft-output Viterbi decoder

The block is above 40,000 cells after synthesis, so `make pnr-sova` lays out
each of its eight units on its own from the same flow setup and SDC, at
80 MHz with the half-period split of the unit boundaries. `make
pnr-sova-UNIT` runs one unit, and `make -j N pnr-sova` runs N at once. Every
unit is below 40,000 cells after synthesis, the largest being `acs` with its
butterflies and best-state tree at 35,076. The owed credit of the output
unit passes through `rbl_sova_ingest` to its idle flag, which
`rbl_sova_ctrl` registers, so these ports take the shares given in the SDC.
The units other than `delay` are laid out at 40% utilization. `delay` places
its ten 64 x 64 macros in one column of five facing pairs on a fixed die,
with its pins on the north and south edges. The results are given below.

| Unit | Cells after synthesis | Cells | Area (um2) | Utilization | Setup slow (ns) | Setup fast (ns) | Hold slow (ns) | Hold fast (ns) | DRC | Routed | Result |
|---|---|---|---|---|---|---|---|---|---|---|---|
| ingest | 1,569 | 1,984 | 30,280 | 47% | +0.766 | +2.479 | +0.520 | +0.182 | 0 | yes | pass |
| acs | 35,076 | | | | | | | | | no | not finished |
| survivor | 20,378 | 29,647 | 447,534 | 54% | +1.572 | +4.153 | +0.494 | +0.160 | 0 | yes | pass |
| delay | 4,340 | | | | | | | | | no | fail, global routing |
| update | 13,510 | 16,401 | 253,033 | 48% | +1.620 | +4.264 | +0.454 | +0.156 | 0 | yes | pass |
| output | 5,057 | 6,991 | 113,240 | 50% | +0.416 | +1.519 | +0.447 | +0.192 | 0 | yes | pass |
| sync | 2,159 | 3,793 | 68,824 | 59% | +2.110 | +4.438 | +0.451 | +0.191 | 0 | yes | pass |
| ctrl | 2,912 | 3,677 | 58,643 | 47% | +1.135 | +2.085 | +0.312 | +0.183 | 0 | yes | pass |

The first run of `ingest` missed setup by 2.118 ns at the slow corner, on
the path from the owed credit to the idle flag, which crosses two unit
boundaries and had no budget under the half-period split. The shares in the
SDC give it one (`o_credit_owed` leaves within 2.5 ns of the clock and
`i_ingest_idle` arrives 9.5 ns after it), and the second run passed, as did
the second runs of `ctrl` and `output` under the same SDC. `acs` was still in
detailed routing after about two hours (34,810 and then 23,166 violations
after its first two passes, +1.07 ns setup after global routing). `delay`
failed global routing in both of its runs. The first placed neighbouring
banks side by side, and the routes of each step bit, which reach bank j/64
and bank 5 + j/64, had to cross a macro. The second paired banks k and k + 5
and failed with a total overflow of 1,823 (Metal2 1,182) at 18% usage, where
clock-tree nets and routes at the macro edges cross the macros vertically.
`syn/pdn.tcl` now takes the macro grid's cells from the macros found in the
design. The Reed-Solomon and BCH layouts above ran with the previous script,
which named the 256 x 16 macro.

## Known issues

Reed-Solomon decoder:

- The fixed-point model fails 40 of 5,000 RS(255,239) frames at 6.35 dB
  against 36 for the floating-point model, at the expected scaling of 2.5 LLR
  steps per natural unit. The target allows a difference of 3.6 frames. Both
  variants decode the same noise realizations from seed 4421, and 14 frames
  disagree (9 fail in the fixed-point model only, 5 in the floating-point
  model only). The check stays in `make test` as a known failure
  (`dv/tests/known_failures.txt`). No systematic loss of the fixed-point
  model is seen: with 14 disagreeing frames the difference of the two counts
  has a standard deviation of about 3.7 frames, and on the 20,000 frames of
  `make scale` at the same SNR and scaling the two models fail 181 and 179.
- The latency bound is not met by the words in flight through a full sink
  stall (up to 10,267 cycles in `lcc_255_223_early_full`) or with the sink
  ready on every other cycle in RS(255,239) (2,305 cycles). The
  specification rates latency with the sink ready on a random 75% or 40% of
  cycles, and the testbench checks the bound only there.
- The latency bound holds for frames offered at the rated rate. One-beat
  frames are admitted every ADMIT_PERIOD cycles (360 in RS(255,239)), faster
  than one word every 384 cycles, and in a run of eight of them with the sink
  ready on 75% of cycles a word reached 1,540 cycles against the bound of
  1,536. The case `lcc_255_239_reset_rising_full` therefore runs its sink at
  90%.
- The hold budget of the unit boundaries (minimum input delay 0 and the
  flow's 0.2 ns hold margin) costs hold buffers on registers that take a
  boundary input directly. Clock tree synthesis inserted 3,332 of them in
  `interp` and 1,570 in `reencoder` of RS(255,223), 1,784 and 881 in
  RS(255,239), and 1,419 in `select` of RS(255,223) in the release 1.0
  layouts (`make pnr`, log of stage 4_1_cts). They add area and routing, and
  a minimum input delay matched to the sending register would save most of
  them.
- A few registers that hold per-word settings have no reset and rely on
  their valid flags (`n_s_r` of `rbl_select`, `eta_r` of `rbl_interp`,
  `fetch_e_r` and the slot contexts of `rbl_outcheck`, `flip_rank_r` of
  `rbl_reencoder`). The gate-level run of this state resolves every output
  from X, but a new synthesis can map a register's next state so that a
  4-state simulation never resolves it: a netlist of an intermediate state
  of this change mapped the reset of bit 4 of `build_count_r` of
  `rbl_reencoder` as NOT (Q OR NOT Q), and the gate-level run passed only
  with that bit forced once.
- The coverage figure counts Verilator's statement blocks and branch arms,
  which is coarse. The corner cases rest on the cover points.
- The interpolator now copies its word inputs in the cycle after its start,
  the same clock edge at which a re-encoder that starts in that cycle first
  changes a result (w), so the hand-off has no cycle of margin. The assertion
  `a_reenc_results_held` of `rbl_lcc_top` checks it in every simulation, and
  the design review row DR-11 gives the case.

Telecommand BCH decoder:

- At ETA 4 with the reset limits, 99.880% of 20,000 noisy tail sequences
  at 5.0 dB are reported as tails, below the 99.9% target (`make bch-tail`,
  seed 7919). 10 of the 24 missed tails have a tail distance equal to the
  selected candidate's, and the rule of the architecture reports a tail only
  when its distance is smaller. With ties taken as tails the same run gives
  99.93%, still with no valid codeblock reported as a tail. The rule was
  kept as specified. In the CCSDS error-correcting mode the target is met
  (99.955%).
- The case `bch_fallback_remainder` cannot be generated: no codeblock falls
  back with a nonzero remainder, because a selected vector always decodes to
  a codeword (none in 4,000,000 model codeblocks). The case stays in
  `make test` as a known failure, and the remainder check of
  `rbl_bch_outcheck` is a guard that no codeblock reaches.
- The reset SOFT_LIMIT of 13 rejects a single error on a bit of reliability
  14 or 15, so about 0.05% of codeblocks fall back even at high Eb/N0 (11 of
  20,000 at 7.25 dB in `make bch-sweep`). A larger SOFT_LIMIT removes this
  floor at the cost of accepting more random codeblocks.
- Random-LLR codeblocks are accepted at 99.99% with the reset limits
  (`make bch-soft-limit`). Chase decoding of this short code finds a
  codeword within the limits for nearly any word, and only the tail rule
  tells a tail sequence apart.
- The fourth row of equation (2) in `rbl_bch_recover` (a transformed
  position where q1 vanishes) is never reached by a selected vector: an
  earlier vector reaches the same codeword at the same soft distance and
  wins the tie (none of 200,000 model codeblocks). It is excluded from
  coverage with that reason and kept as the reference gives it. The matching
  arm of the evaluator in `rbl_bch_select` is reached.
- Every register of the BCH decoder that steers control now has a
  synchronous reset. Data registers qualified by a reset-cleared valid or
  start have none. `make gls-bch` resolves every output from X, but, as for
  the Reed-Solomon registers above, a new synthesis can map one so that a
  4-state simulation never resolves it.
- The directed case "exactly one error in one vector" is drawn as one vector
  within one bit of the sent codeword, because at ETA 3 and 4 nearly every
  flip gives a vector within one bit of some codeword.
- The BCH decoder expects its LLRs at 1.5 steps per natural unit, and the
  Reed-Solomon block at 2.5. Above 1.5 most reliabilities saturate at 15 and
  candidates tie in soft distance.
- The interpolator's control resets were checked by the tests and by a proof
  of the ingest and sorter against the previous ingest, but the flattened
  decoder with all new resets against the previous one came back undecided
  from yosys-abc's dsec after 19 minutes, so no top-level equivalence is
  claimed for that change.
- The input ready rule is checked at the ports only loosely before a first
  beat, because the slot and hand-off wait depends on internal events. The
  testbench prints the refused cycles and the longest wait.
- The floating-point variant of the model has no status beat and runs with
  the limits open. It serves the coding-gain comparison only.
- The top-level and gate-level testbenches share their clock, port checks,
  watchdog, expected-file reading, beat comparison, input port rules and the
  reset and register tasks (`rbl_tb_host`), but each still declares its own
  DUT wiring and bus-model instances, which `duplicates` lists, as it lists
  the counter hook-up that the three register files repeat around
  `rbl_counter_bank`.
- m59 changes a quotient term in `rbl_bch_interp_coef` that no binary
  codeblock reaches: a unified iteration never grows the polynomial its
  backward step divided, because each toggle changes the parity of the test
  vector and with it the difference of the two weights. `unit_bch_interp`
  kills it with 16 codeblocks whose points come from words over GF(2^6), so
  the line is tested as a unit but is dead in the block. m41 (the RAM enable
  of the slots) only adds reads that recovery never uses, and it is killed by
  the testbench assertion `a_slot_owner_only`, which reads the slot arrays'
  enables by hierarchical reference. m51 is proved equivalent only with
  out-of-range reads taken as zero (`prove.sh -z`), as Verilator takes them.
  The proof of m53 on the BCH units used Yosys equiv_induct, and the row is
  killed by the Reed-Solomon case `lcc_255_239_smoke`. m35 left the table
  because the rewritten selection no longer has its line, and eight rows
  were drawn for the revision-2 units. Of these, m98 (the drop state of
  ingest) survives `bch_smoke` and is killed by `bch_len_late`, and m101
  (the reset value of the APB slave's setup flag) survives `bch_registers`
  and is killed by the register unit test `unit_regs`.

Soft-output Viterbi decoder:

- The fixed-point bit error rate is not within 10% of the floating-point
  model's at the 10^-4 point: 72 against 61 errors at rate 1/2 and 494
  against 399 at rate 7/8, on 10^6 bits from seed 7411
  (`gain_fixed_point_sova`, a known failure in `make test`). The
  floating-point decoder run on the same 5-bit quantized input makes 79 and
  474 errors, the fixed-point ML bits exactly, so the loss comes from the
  5-bit input and the survivor depth, not from the integer arithmetic. The
  second attempt, DIFF_SHIFT 1 from the chain run, took the counts from 85
  and 502 to 72 and 494.
- The chain gains little: LCC at ETA 4 on the SOVA's LLRs reaches 1%
  codeword failures at 2.22 dB against 2.24 dB for hard decoding of the
  signs, and hard decoding of the ML bits reaches it at 2.21 dB
  (`make sova-chain`, seed 8101). The Viterbi decoder's errors come in
  bursts, so a wrong symbol mostly holds several wrong bits that one flip
  of its least reliable bit does not correct. An LLR of 0 (a tie of the two
  paths, 0.33% of the LLRs at 2.3 dB) reads as bit 0 whatever its ML bit is;
  a floor of 1 on the magnitude would take LCC to 2.20 dB in the model, but
  the architecture asks for LLR 0 on a one-step erased stream.
- At rate 7/8 the survivor depth L = 64 of the architecture loses 0.25 dB
  (95% interval 0.15 to 0.59 dB) at the 10^-4 point against L = U = 128
  (5.83 against 5.58 dB,
  `make sova-depth`), and nothing at rate 1/2. A side run gave 0.02 dB for
  L = 96 with U = 32, which would still fit the delay-line macros but changes
  the latency bound, the flush, the credit and every expected file, so it
  needs a review of the architecture first.
- Node synchronization at rate 7/8 with LOCK_WINDOW at its minimum of 32
  misses the lock figure: at best 682 of 800 trials lock within 8 lock times
  a phase, with 23 losses of lock in 994,248 locked positions (threshold 4,
  `make sova-sync`). Rate 1/2 meets it at windows 32 and 256, and rate 7/8
  at window 1024 (threshold 61). The decoded bits of rate 7/8 err in bursts,
  so a short window cannot tell the right phase from a wrong one. The reset
  values (256, 63) suit rate 1/2, and software sets the window and the
  threshold with the rate (`doc/sova_specification.rst`, section 6). The run
  took rate 7/8 at its own 10^-4 Eb/N0 of 5.35 dB.
- The SymbiYosys proofs run at K = 3, L = 8, U = 8 and a FIFO of 8 with
  the slip decision free. The flush of at most 71 cycles is proved, and the
  48 cycles seen in the random Verilator run of the same harness are not
  (no closure by induction at depth 50, nor by abc pdr in 15 minutes). The
  order of the data from issue through the ACS, delay line and update is
  not in the proofs: their flags are ordered by the step pipe proof, and
  the LLR values are checked by the bit-exact simulations only. The proofs
  of the stream file assume the step pipe and credit bookkeeping proved in
  the credit file.
- The register unit testbenches share their APB driver, response checks
  and counter model (`dv/unit/rbl_unit_apb.svh`), but `rbl_sova_ctrl`
  repeats the counter read map of `rbl_apb_regs` and `rbl_bch_regs` around
  `rbl_counter_bank` (a run of 35 lines that `duplicates` lists). A shared
  counter-window decoder would serve all three, and it would change the
  released register files and their layouts.
- The gate-level testbench of the soft-output Viterbi decoder repeats the
  DUT and bus-model wiring, the reset and register tasks and the beat
  comparison of the BCH one, because `rbl_tb_host` imports the Verilator
  testbench package and does not compile in Icarus. The gate-level run
  takes no slip or reset stimulus, and only `sova_lengths` is its default
  case (`sova_rates` passed the same run by hand, 412 beats).
- The layout of the soft-output Viterbi decoder is not complete (`make
  pnr-sova`, Layout). `acs` (35,076 cells after synthesis) was still in
  detailed routing after about two hours, with 23,166 violations after the
  second pass, and no result. `delay` failed global routing in both runs,
  at best with a total overflow of 1,823 at 18% usage around its ten macros;
  pins on the east and west edges at the channel heights or another macro
  arrangement are the next steps.
- The unit boundaries of the soft-output Viterbi layout take a minimum
  delay of 0, as the Reed-Solomon units do, which costs hold buffers:
  4,159 in `survivor`, 2,197 in `delay`, 1,723 in `update`, 868 in `output`
  and 842 in `sync`.
- The delay line keeps a read holding register that the macro's own held
  read data would make unnecessary (320 flops), because the architecture
  places it there.

## What was run

This state was checked by `.ci/run` on a clean clone with an empty HOME at
commit 3286380. The commits after it change this section and two testbench
reductions of no effect on the checks (the SOVA throughput report and a
gapless send task of the AXI4-Stream source), after which the six SOVA
throughput and rate cases and 47 Reed-Solomon, BCH and SOVA cases on the
changed paths passed again with unchanged figures. It ran
`make lint` (format check, Verilator and slang on both Reed-Solomon builds,
the BCH decoder and the soft-output Viterbi decoder), `make elab`,
`make formal` (the slot scheduler proofs and the soft-output Viterbi proofs,
all pass, and the four runs that must fail do), `make test` (192 passed, and
the known failures `gain_fixed_point_255_239`, `gain_fixed_point_sova` and
`bch_fallback_remainder`), `make coverage` (the three blocks at 100% / 100%
with their exclusions, 18 of 18, 41 of 41 and 71 of 71 cover points) and
`make mutants` (86 killed and 11 survivors that the table marks equivalent
or waived, of 97, pass). The steps took 13, 24, 372, 370, 167 and 455 s of
wall time on 8 cores, and about 140 minutes of processor time, so a 2-core
machine needs about 70 minutes, above the 30-minute aim. Each mutant's copy
and build are removed once its verdict is written, so a full table needs a
few megabytes. `make synth BUILDS=255_239` and `make gls` ran on the RTL
and gate-level testbench of this state, and both passes were bit-exact
(5 of 5 words, no unknown bit). No RTL change of this state reaches
synthesis, so no layout was run for it.

`make synth-sova` and `make gls-sova` ran on the RTL of this state except
the idle status fix of `rbl_sova_ingest` and `rbl_sova_output` (DR-S8), and
`sova_rates` passed the same gate-level run by hand (412 beats, 4,668
cycles). The units of `make pnr-sova` ran on the RTL of this state (`ingest` and
`output` after the idle fix, the other units on the commit before it, which
the fix does not change), `ingest`, `ctrl` and `output` with the SDC of this state and the others
before its two owed-credit shares were added, which touch none of their
ports. The soft-output Viterbi figures of `make sova-chain`,
`make sova-depth`, `make test` (`gain_agreement_sova`,
`gain_fixed_point_sova`) come from runs at DIFF_SHIFT 1 and OUT_GAIN 8.
The gain choice of `make sova-chain-gain` ran once, while DIFF_SHIFT 2 and
OUT_GAIN 16 were committed, and was not run again. `make sova-scale`
ran again at DIFF_SHIFT 1 and picked the committed 1.5. `make sova-sweep`
and `make sova-sync` ran at DIFF_SHIFT 2 and OUT_GAIN 16: their figures come
from the full-traceback reference and from the ML bits, which the shift and
gain do not change. The BCH figures of
`make bch-sweep`, `make bch-scale`, `make bch-soft-limit` and `make bch-tail`
come from one run each of the committed model, and the BCH scale sweep ran
before its pick of 1.5 was committed. The soft-output Viterbi mutant rows
m81, m83 and m86 were proved equivalent by `dv/mutants/prove.sh` by hand, and
m82 and m97 were shown equal by SymbiYosys miters run by hand that are not
kept in the repository. `make synth-bch`, `make gls-bch` and `make pnr-bch`
ran on the BCH RTL of this state (the layout before an assertion constant
changed), and the layouts of `ctrl` of both Reed-Solomon builds on the
Reed-Solomon RTL of this state.

Not run: the gate-level simulation of a routed netlist, the RS(255,223)
netlist in Icarus, DRC and LVS sign-off decks outside the flow's own router
checks, the layout of the Reed-Solomon block whole and of the soft-output
Viterbi decoder whole.
