# Rabaul-LCC

Rabaul-LCC is a soft-decision Reed-Solomon decoder for primitive length-255
codes over GF(2^8), written in SystemVerilog. It decodes with the
low-complexity Chase algorithm: re-encoding and coordinate transformation,
unified backward-forward interpolation over Gray-ordered test vectors,
root-counting polynomial selection and full-Chien-search codeword recovery.
It takes one symbol of eight 5-bit LLRs per AXI4-Stream beat and returns the
corrected symbols followed by a status beat. APB4 registers set the number of
flipped positions and the shortened length and hold the counters.

## Block diagram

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
  all stages    rbl_ctrl: rbl_slot_sched, rbl_apb_regs, slot contexts <-- APB4
```

## Features

- Two builds from one RTL top (`rtl/rbl_lcc_top.sv`): `rbl_lcc_255_239`
  (NSYM 16, up to 8 test vectors, one word per 384 cycles) and
  `rbl_lcc_255_223` (NSYM 32, up to 16 test vectors, one word per 1,024
  cycles). FIELD_POLY, FCR and TAG_W are build parameters.
- Shortened lengths N_s from NSYM+1 to 255, with pads that never enter the
  unreliable set, and ETA from 0 to ETA_MAX, both sampled per frame.
- Length errors (early and late tlast) are completed or dropped and flagged.
- Syndrome check of every output word with fallback to the hard decisions.
- Wrapping 32-bit counters with a one-cycle snapshot.
- One clock, one synchronous active-low reset, SRAM macros behind
  `rbl_ram_sp`.

The specification is in `doc/specification.rst`, the ports, beats and
registers in `doc/interface.rst`, the design review in
`doc/design_review.rst` and the verification plan in
`doc/verification.rst`. Software sees the block through
`sw/rbl_lcc_regs.h`.

## Use

The tools are Verilator 5.052, slang, Yosys with read_slang, SymbiYosys,
Icarus Verilog and Python 3 with numpy, galois, reedsolo and pytest. The
OpenROAD flow scripts with the IHP SG13G2 PDK (`FLOW_HOME`, `PDK_ROOT`) are
needed for `make synth` and for the RAM wrapper check, which compares
`rbl_ram_sp` with the macro's own Verilog model.

| Target | What it runs |
|---|---|
| `make lint` | Verilator -Wall and slang on both builds |
| `make elab` | Yosys elaboration of both builds, failing on latches, loops, undriven or multiply driven nets |
| `make test` | model self-checks, unit testbenches, every top-level case in `dv/tests/cases/` on both builds, coding-gain checks |
| `make formal` | SymbiYosys proofs of the slot scheduler |
| `make coverage` | line and branch coverage of `rtl/` over every top-level case of both builds, and the cover points of the test plan |
| `make mutants` | the 30 deliberate one-line faults of `dv/mutants/mutants.tsv`, each applied to a copy and run against its test |
| `make gain` | coding-gain checks of the model alone |
| `make sweep` | the SNR sweep that found the committed Eb/N0 constants (outside CI) |
| `make scale` | the sweep that chose the LLR scaling of the model's quantizer (outside CI) |
| `make synth` | OpenROAD-flow-scripts synthesis of both builds and setup slack (outside CI) |

CI runs `.ci/run`, which installs the Python packages and calls
`make lint`, `make elab`, `make formal`, `make coverage`, `make mutants` and
`make test`. The test command is `make test`.

## Measured results

Every figure below names the make target that measured it. Cycle counts
come from simulation and do not depend on the machine.

| Figure | RS(255,239) | RS(255,223) | Target | Measured by |
|---|---|---|---|---|
| Output period, input always valid, random sink ready 75% / 40% | 360 cycles | 961 cycles | 384 / 1,024 | `make test` (`*_throughput`, `*_rate_interp`) |
| Largest last-in to last-out latency over the rated cases | about 1,040 cycles | about 2,260 cycles | 1,536 / 4,096 | `make test` |
| Interpolation and selection, error-free word at ETA_MAX | 286 cycles | 806 cycles | 340 / 960 | `make test` (`*_clean_eta_max`) |
| Re-encoder, every word | 108 cycles | 332 cycles | 200 / 500 | specification section 5 |
| Words with some vector at most t errors that are corrected (10,000 model words) | 100% | 100% | 99% | `make test` (`gain_correction_*`) |
| Fixed-point / floating-point frame failures, 5,000 frames at 1% floating FER, 2.5 LLR steps per natural unit | 40 / 36 | 69 / 64 | within 10% | `make test` (`gain_fixed_point_*`) |
| Line and branch coverage of `rtl/` (87 points excluded with reasons, 98.7% without) | 100%, 100% | | 90% | `make coverage` |
| Cover points of the test plan hit | 18 of 18 | 18 of 18 | all | `make coverage` |
| Mutants killed | 29 of 30, one proved equivalent by eqy | | | `make mutants` |
| Slot scheduler proofs (ordering, ownership, nothing lost, every word freed within 28 cycles under the stated environment) | unbounded, pass | | | `make formal` |
| Standard cells after synthesis | 76,841 | 110,395 | | `make synth` |
| Area after synthesis, SRAM macros included | 1.10 mm2 | 1.53 mm2 | | `make synth` |
| Worst setup slack at the slow corner, before placement | +3.15 ns | +3.10 ns | >= 0 at 80 MHz | `make synth` |

The synthesis slack is taken on the netlist before placement, with no wire
parasitics and with the reset paths into registers excluded, so it is an early
figure. The worst path runs from i_m_axis_tready through the status beat into
the 32-bit counters. Place
and route (`make pnr`) is not part of this release and has not been run.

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

## Known issues

- The fixed-point model fails 40 of 5,000 RS(255,239) frames at 6.35 dB
  against 36 for the floating-point model, at the expected scaling of 2.5 LLR
  steps per natural unit. The target allows a difference of 3.6 frames. Both
  variants decode the same noise realizations from seed 4421, and 14 frames
  disagree (9 fail in the fixed-point model only, 5 in the floating-point
  model only). The check stays in `make test` as a known failure
  (`dv/tests/known_failures.txt`).
- Place and route (`make pnr`) and the gate-level simulation of the
  synthesized netlist in Icarus have not been run. The synthesized netlist is
  80,000 to 117,000 cells, so layout would run unit by unit or at reduced
  sizes from one config.
- The coverage figure counts Verilator's statement blocks and branch arms,
  which is coarse. The corner cases rest on the cover points.
