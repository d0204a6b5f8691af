# Rabaul-LCC

Rabaul-LCC is a soft-decision Reed-Solomon decoder for primitive length-255
codes over GF(2^8), written in SystemVerilog. It decodes with the
low-complexity Chase algorithm: re-encoding and coordinate transformation,
unified backward-forward interpolation over Gray-ordered test vectors,
root-counting polynomial selection and full-Chien-search codeword recovery.
It takes one symbol of eight 5-bit LLRs per AXI4-Stream beat and returns the
corrected symbols followed by a status beat. APB4 registers set the number of
flipped positions and the shortened length and hold the counters.

This is release 1.0. `.ci/run` passes on both builds, with one known
failure of a coding-gain target (RS(255,239) fixed point, under Known
issues). The synthesized RS(255,239) netlist passes `make gls`, and
`make pnr` lays out every unit of both builds without a routing or timing
fault at 80 MHz. The measured figures, the layout tables, the known issues
and what was run and what was not are given below.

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

The specification is in `doc/specification.rst`, the ports, beats and
registers in `doc/interface.rst`, the design review in
`doc/design_review.rst` and the verification plan in
`doc/verification.rst`. Software sees the block through
`sw/rbl_lcc_regs.h`.

## Use

The tools are Verilator 5.052, slang, Yosys with read_slang, SymbiYosys,
eqy (for `dv/mutants/prove.sh`), Icarus Verilog and Python 3 with numpy,
galois, reedsolo and pytest. The OpenROAD flow scripts with the IHP SG13G2
PDK (`FLOW_HOME`, `PDK_ROOT`) are needed for `make synth`, `make pnr` and
`make gls`. `make test` also needs Icarus and `PDK_ROOT`, because its RAM
wrapper check compares `rbl_ram_sp` with the macro's own Verilog model.

| Target | What it runs |
|---|---|
| `make lint` | Verilator -Wall and slang on both builds |
| `make elab` | Yosys elaboration of both builds, failing on latches, loops, undriven or multiply driven nets |
| `make test` | model self-checks, unit testbenches, every top-level case in `dv/tests/cases/` on both builds, coding-gain checks |
| `make formal` | SymbiYosys proofs of the slot scheduler |
| `make coverage` | line and branch coverage of `rtl/` over every top-level case of both builds, and the cover points of the test plan |
| `make mutants` | the 30 one-line RTL faults of `dv/mutants/mutants.tsv` (deliberate test bugs), each applied to a copy and run against its test |
| `make gain` | coding-gain checks of the model alone |
| `make sweep` | the SNR sweep that found the committed Eb/N0 constants (outside CI) |
| `make scale` | the sweep that chose the LLR scaling of the model's quantizer (outside CI) |
| `make synth` | OpenROAD-flow-scripts synthesis of both builds, setup slack, and a failing check for any path from the input stream's payload to its tready or from the output stream's tready to its outputs (outside CI) |
| `make pnr` | layout of every unit of both builds, unit by unit, with `syn/pnr_report.py` checking each run; `make -j N pnr` runs N units at once, `make pnr-UNIT-BUILD` one (outside CI) |
| `make gls` | the synthesized RS(255,239) netlist in Icarus from an unknown start, on the case `lcc_255_239_gls` (outside CI, after `make synth`) |

CI runs `.ci/run`, which installs the Python packages and ccache and calls
`make lint`, `make elab`, `make formal`, `make test`, `make coverage` and
`make mutants`, printing the wall and processor time of each. The test
command is `make test`. The model's stimulus and expected files are kept in
`build/gen` under a hash of the case and the model sources, so coverage and
mutants reuse those of `make test`. `make test`, `make coverage` and
`make mutants` run one job per usable core by default (`TEST_ARGS=--jobs=N`,
`COVERAGE_ARGS=--jobs=N`).

## Measured results

Every figure below names the make target that measured it. Cycle counts
come from simulation and do not depend on the machine.

| Figure | RS(255,239) | RS(255,223) | Target | Measured by |
|---|---|---|---|---|
| Top-level cases with every output word bit-exact to the model | 39 of 39 | 38 of 38 | every word | `make test` (`lcc_*`) |
| Output period, input always valid, random sink ready 75% / 40% | 360 cycles | 961 cycles | 384 / 1,024 | `make test` (`*_throughput`, `*_rate_interp`) |
| Largest last-in to last-out latency, every case but `*_sink_toggle`, words in flight through a full sink stall left out | 1,461 cycles | 3,045 cycles | 1,536 / 4,096 | `make test` (`*_early_full`) |
| Interpolation and selection, error-free word at ETA_MAX | 286 cycles | 806 cycles | stage budget 340 / 960 | `make test` (`*_clean_eta_max`) |
| Re-encoder, every word | 108 cycles | 332 cycles | stage budget 200 / 500 | `make test` (assertion `a_latency` of `rbl_reencoder` on every word of every case) |
| Words with some vector at most t errors that are corrected (10,002 model words) | 100% | 100% | 99% | `make test` (`gain_correction_*`) |
| Fixed-point / floating-point frame failures, 5,000 frames at 1% floating FER, 2.5 LLR steps per natural unit | 40 / 36 | 69 / 64 | within 10% | `make test` (`gain_fixed_point_*`) |
| Line and branch coverage of `rtl/` (149 points excluded with reasons, most of them the support logic of assertions; 98.8% without) | 100%, 100% | | 90% | `make coverage` |
| Cover points of the test plan hit | 18 of 18 | 18 of 18 | all | `make coverage` |
| Mutants killed (deliberate test bugs applied to a copy) | 29 of 30, and m29 marked equivalent in the table | | | `make mutants` |
| Slot scheduler proofs (ordering, ownership, nothing lost, every word freed within 28 cycles under the stated environment) | unbounded, pass | | | `make formal` |
| Cells after synthesis, the six SRAM macros included | 77,107 | 110,313 | | `make synth` |
| Area after synthesis, SRAM macros included | 1.12 mm2 | 1.53 mm2 | | `make synth` |
| Worst setup slack at the slow corner, before placement | +3.75 ns | +3.05 ns | >= 0 at 80 MHz | `make synth` |
| Paths from the input stream's payload to its tready, from the output stream's tready to its outputs | none | none | none | `make synth` |
| Gate-level run of the synthesized netlist, case `lcc_255_239_gls` (5 words, 6,163 cycles) | pass: control outputs known in every cycle from the start from X, second pass bit-exact | | bit-exact, control outputs known | `make gls` |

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

The synthesis slack is taken on the netlist
before placement, with no wire parasitics and with the reset paths into
registers excluded, so it is an early figure. In the gate-level run, word 0
of the first pass after the start from X holds 137 unknown data bits, and 6
counter bits are unknown. They come
from X-pessimism of the cell models around the syndrome registers of
`rbl_outcheck`, whose start value the RTL discards. The run therefore
repeats the case after a second reset and requires that pass to be
bit-exact (`doc/verification.rst`, section 7).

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

## Layout

The whole block is 77,000 and 110,000 cells after synthesis, above the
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
and build, each from `make pnr-UNIT-BUILD`.

| Unit | Build | Cells | Area (um2) | Setup slow (ns) | Setup fast (ns) | Hold slow (ns) | Hold fast (ns) | DRC | Routed | Result |
|---|---|---|---|---|---|---|---|---|---|---|
| ctrl | 255_239 | 3,648 | 59,510 | +0.945 | +1.713 | +0.425 | +0.184 | 0 | yes | pass |
| ctrl | 255_223 | 3,687 | 59,804 | +1.000 | +1.729 | +0.445 | +0.186 | 0 | yes | pass |
| ingest | 255_239 | 4,068 | 64,714 | +0.384 | +2.266 | +0.268 | +0.180 | 0 | yes | pass |
| ingest | 255_223 | 7,166 | 116,082 | +0.487 | +2.300 | +0.244 | +0.164 | 0 | yes | pass |
| interp | 255_239 | 19,145 | 280,103 | +1.081 | +4.068 | +0.401 | +0.142 | 0 | yes | pass |
| interp | 255_223 | 26,925 | 412,647 | +0.029 | +3.604 | +0.397 | +0.129 | 0 | yes | pass |
| outcheck | 255_239 | 2,904 | 99,185 | +1.555 | +2.267 | +0.398 | +0.144 | 0 | yes | pass |
| outcheck | 255_223 | 4,284 | 118,860 | +1.504 | +2.251 | +0.431 | +0.151 | 0 | yes | pass |
| recover | 255_239 | 4,691 | 75,120 | +2.330 | +2.866 | +0.315 | +0.184 | 0 | yes | pass |
| recover | 255_223 | 7,483 | 116,263 | +2.338 | +2.871 | +0.504 | +0.174 | 0 | yes | pass |
| reencoder | 255_239 | 13,503 | 180,115 | +1.575 | +4.217 | +0.350 | +0.107 | 0 | yes | pass |
| reencoder | 255_223 | 21,523 | 289,339 | +2.441 | +4.583 | +0.459 | +0.168 | 0 | yes | pass |
| select | 255_239 | 6,484 | 100,803 | +2.934 | +4.767 | +0.411 | +0.176 | 0 | yes | pass |
| select | 255_223 | 9,713 | 159,990 | +2.950 | +4.744 | +0.310 | +0.114 | 0 | yes | pass |
| word_buf | 255_239 | 694 | 120,080 | +2.369 | +4.436 | +0.521 | +0.203 | 0 | yes | pass |
| word_buf | 255_223 | 694 | 120,080 | +2.369 | +4.436 | +0.521 | +0.203 | 0 | yes | pass |

Cells count the standard cells after routing, hold buffers included and
fill cells left out, and the area includes the SRAM macros. The first run of
`word_buf` missed setup by 0.11 ns at the slow corner on its read data, which
leaves the macro 5.0 ns after the clock and then passes a 4-to-1
multiplexer. Its boundary budget then moved to the SRAM side, because
`rbl_recover` registers that data as it arrives, and the second run passed.
`rbl_word_buf` has no build parameters, so its 255_223 run lays out the same
netlist. The first run of `ingest` of RS(255,223) was stopped after 19
repair passes of detailed routing had left the same 21 Metal3 spacing
faults, between east-edge pins and the VDD via stacks where the Metal1 rails
meet the core ring. Its pins now sit on the north and south edges
(`syn/config.mk`). `select` of RS(255,223) is laid out at 30% utilization
and a placement density of 0.45 (`syn/config.mk`), the other units without
SRAM macros at 40% and 0.60.

The larger units need many passes of the detailed router, and their first
runs were stopped while it was still working. For these units, the layout
in the table took the placement and global route of the last stopped run and
ran detailed routing again to the end. The router's violation count after
each pass is given below. A run that reaches zero then repairs antennas and
routes the repaired nets again, which gives the second group of counts.

| Unit | Build | Router violations after each pass |
|---|---|---|
| interp | 255_239 | 13,027, 6,956, 6,632, 512, 0, then 13, 1, 0 |
| interp | 255_223 | 18,842, 9,574, 8,734, 798, 16, 0, then 223, 33, 10, 0 |
| reencoder | 255_239 | 10,328, 5,923, 5,461, 461, 13, 1, 1, 1, 1, 0, then 10, 0 |
| reencoder | 255_223 | 17,091, 9,866, 8,994, 897, 19, 0, then 102, 6, 14, 0 |
| select | 255_223 | 7,594, 4,121, 3,688, 313, 3, 1, 1, 0, then 58, 12, 7, 0 |

The worst setup path of `interp` of RS(255,223), +0.029 ns at the slow
corner, runs from the boundary input i_start, which has half the period,
through the buffer tree that fans it out to the result registers and a hold
delay cell on their input.

## Known issues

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
- `interp` of RS(255,223) meets setup at the slow corner by only
  +0.029 ns after layout (section Layout). A register on i_start inside the
  unit, or a smaller hold budget at its boundary, would widen the margin.
- The hold budget of the unit boundaries (minimum input delay 0 and the
  flow's 0.2 ns hold margin) costs hold buffers on registers that take a
  boundary input directly. Clock tree synthesis inserted 3,332 of them in
  `interp` and 1,570 in `reencoder` of RS(255,223), 1,784 and 881 in
  RS(255,239), and 1,419 in `select` of RS(255,223) (`make pnr`, log of
  stage 4_1_cts). They add area and routing, and a minimum input delay
  matched to the sending register would save most of them.
- `ingest` decides whether the first beat of a frame ends it from tlast and
  from i_cfg_n_s, although N_s of at least NSYM+1 never ends a frame at its
  first beat. That comparison sits on the unit's worst setup path
  (i_cfg_n_s to o_complete, +0.384 ns at the slow corner in RS(255,239)).
  A form that tests only the registered countdown passed `make lint`,
  `make elab`, `make test`, `make coverage`, the ingest mutants and a Yosys
  equivalence check against the present logic over the legal N_s range, and
  its RS(255,239) layout had +2.243 ns. Its synthesized netlist failed
  `make gls`, and the present form was kept. The cause is X-pessimism in
  another unit, see the next item.
- Some registers without reset are cleared by a first-step term
  (`first ? 0 : acc`), and synthesis can fold that clear into the logic so
  that a 4-state gate-level simulation never resolves them. With the
  countdown form of `ingest`, synthesis mapped the next state of bit 5 of
  `count_r` in `rbl_select` as Q AND NOT Q, which is 0 in hardware but stays
  unknown in Icarus, and the unknown reached the selected vector and the
  output data. Randomized initial state in the RTL (Verilator, 20 seeds) and
  forcing that one bit for a single cycle in the netlist both pass, so the
  RTL does not depend on the start value. A reset on `count_r` made both
  ingest forms pass `make gls` in a side run. It is not applied, because it
  changes `rbl_select`, whose layouts pass. `syndrome_r`, `diff_count_r` and
  `sym_e_r` of `rbl_outcheck` and `prev_comb_r`, `prev_quot_r` and the held
  values of `rbl_interp_stream` have the same pattern, and a new synthesis
  can remap them too.
- A few registers that hold per-word settings have no reset and rely on
  their valid flags (`e_r` and `n_s_r` of `rbl_recover`, which drive the
  SRAM address while its enable is low after reset, `n_s_r` of `rbl_select`,
  `eta_r` of `rbl_interp`, `fetch_e_r` and the slot contexts of
  `rbl_outcheck`, `flip_rank_r` of `rbl_reencoder`).
- The gate-level run from X cannot resolve the first word through the
  syndrome registers of `rbl_outcheck`, which have no reset, so that word is
  compared bit-exact only in the second pass after a further reset.
- The coverage figure counts Verilator's statement blocks and branch arms,
  which is coarse. The corner cases rest on the cover points.
- No word of the test cases, nor about 7,000 further words drawn from the
  model, has a selected vector together with the fallback, so the rule that
  the status beat keeps the selected vector on fallback is not exercised.
- Six RTL files (`rbl_lcc_top`, both build wrappers, `rbl_types_pkg`,
  `rbl_gf_pkg`, `rbl_apb_regs`) differ from the output of
  `verible-verilog-format --wrap_spaces=2 --column_limit=100`, because their
  columns are aligned by hand, and no format check runs.
- `divide_r` of `rbl_interp` is a second copy of `it_unified_r`.

## What was run

This state was checked by `.ci/run` on a clean clone with an empty HOME:
`make lint`, `make elab`, `make formal`, `make test` (85 passed, among them
the 77 top-level cases, and the known failure `gain_fixed_point_255_239`),
`make coverage` (77 cases over the six build variants) and `make mutants`
(29 of 30 killed, m29 marked equivalent). It took 10 minutes of wall time
on 8 cores, one layout run going beside it, and 51 minutes of processor
time. Half the processor time, about 26 minutes, is the least that a 2-core
machine needs, so the 30-minute aim is met with little margin. After that run, the
source model's payload-change process was made to wait for its mode, a
change checked with the cases `*_src_wobble`, `lcc_255_239_smoke` and
`lcc_255_239_reset_held` and with `make gls`, which gave the same figures. `make synth`
and `make gls` ran on the RS(255,239) netlist of this RTL, before two
declarations were reformatted, and passed with the cell count and slack
given above. The RS(255,223) synthesis figures
come from the same RTL. The mutant m29 was proved equivalent by
`dv/mutants/prove.sh` for NSYM 16 and 32. `make scale` was not run again
for this state, and its pick does not depend on the RTL.

`make pnr` ran for every unit of both builds, with the results given under
Layout. Those runs were made on earlier states of the repository. Between
them and this state, the RTL of the laid-out units changed only inside the
assertion blocks (`ifndef SYNTHESIS`), which synthesis does not read, and in
whitespace, and `syn/` changed only in comments, in the form but not the
values of its constraints, and in the per-unit settings named under Layout,
so the netlists are the same. The whole-block synthesis after the assertion
changes gives the same cell count and slack as before them.

Not run: the gate-level simulation of a routed netlist, the RS(255,223)
netlist in Icarus, DRC and LVS sign-off decks outside the flow's own router
checks, and the layout of the whole block at once.
