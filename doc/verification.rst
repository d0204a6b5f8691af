===============================
Rabaul-LCC Verification Plan
===============================

1. Environment
==============

The reference is the transaction-level Python model in dv/model, written from
the specification in a fixed-point variant (bit-exact reference of the RTL)
and a floating-point variant (coding-gain comparison). For every case file in
dv/tests/cases the model writes the input beats (``.stim``), the expected
output beats and per-word facts (``.exp``), and the list of words that some
test vector can correct (``.cor``). reedsolo, configured to the same field,
encodes the test words and decodes the hard decisions independently.

The top-level testbench (dv/tb) is module-based SystemVerilog run in
Verilator 5.052 with assertions on and random initial state. It instantiates
one build wrapper and drives it through an AXI4-Stream source, an AXI4-Stream
sink and an APB4 master, each a bus-functional module driven by tasks. The
runner dv/run_tests.py builds one model per build, FCR and field polynomial,
runs every case, the unit testbenches and the coding-gain checks, and ends
with one ``N passed, M failed`` line. Cases listed in
dv/tests/known_failures.txt still run and print but do not fail the run.

2. Checks on every run
======================

The checks below run in every top-level case.

==============================  ==========================================================
Check                           Rule
==============================  ==========================================================
Beat comparison                 every output beat (tdata, tuser, tlast) equals the model's
Success implies zero syndromes  syndromes of the output word, computed by the testbench
Changed reliable symbols        on R, the changed positions are exactly the roots of the
                                selected q1 given by the model
Order                           words leave in order, none lost or duplicated
Correction                      every word in ``.cor`` succeeds, at least 99% per run,
                                every miss printed with seed and word index
Latency                         last-in to last-out within 1,536 or 4,096 cycles
Pacing                          completing beats at least ADMIT_PERIOD apart
Reset                           no transfer accepted or offered while i_rst_n is low
Counters                        the six counters and their shadows equal the model's
                                counts at the end, and at every probe under traffic
Watchdog                        a run that stops making progress fails
==============================  ==========================================================

3. Top-level cases
==================

Each case below exists for both builds (``lcc_255_239_*`` and
``lcc_255_223_*``).

==================  ============================================================================
Case                What it adds
==================  ============================================================================
bitexact_eta3/4     about 250 words each: AWGN at three Eb/N0 values, directed error counts
bitexact_mixed      0 .. t+ETA_MAX, ETA at its maximum, 0 and one value between, N_s 255 and 200
random              random AWGN and error words with source gaps
smoke               clean, errors, flip-only, ties and undecodable words at FCR 0
fcr5, poly187       clean and corrected words at FCR 5, and at FCR 1 with FIELD_POLY 0x187
flip                words that only a flipped vector decodes
clean_eta_max       error-free words at ETA_MAX, stage 3 cycle count asserted
throughput          input always valid, sink ready on a random 75% or 40% of cycles, period
rate_interp         asserted at one word per 384 or 1,024 cycles
sink_toggle         sink ready toggling every cycle
src_stall           source stalls inside frames and then bursts, latency bound on every word
sink_stall          1,500 or 4,000 cycle sink stall under rated input, recovery asserted
corners, limits     ties, t and t+1 errors, roots at alpha^0 and at e = N_s-1, undecodable
lengths             N_s at NSYM+1 and several other lengths
pad_root            a q1 root at a pad disqualifies a vector
length, len_back    early and late tlast, back to back with good frames
eta_switch          ETA and NS changed between frames, ETA 0 included
cfg_in_frame        ETA and NS written inside a frame
cfg_first_beat      ETA or NS written in the cycle of a first beat
counters            counters and shadows probed in every cycle
registers           every register, reset value, strobe, PSLVERR case and PPROT value,
                    snapshots and reads around increments
reset_*             reset in idle, in a frame, in an output packet, with every slot full and
                    repeatedly, each followed by a first beat and an APB access in the first
                    cycle after reset
==================  ============================================================================

4. Unit testbenches
===================

The hardest units have testbenches of their own, driven by model vectors.

==============  =====================================================================
Check           What it covers
==============  =====================================================================
unit_interp     q0 and q1 of every vector, vanishing at every point, every Gray step
                at ETA_MAX, forward-step weight ties, the cycle count of every
                iteration against section 5 of the specification, backpressure,
                reset in mid-word
unit_recover    every case A to D of recovery many times, zero gating, the inverter
                for all 256 inputs, FCR 0, 1 and 7, FIELD_POLY 0x11D, 0x12B and 0x187,
                selection with its queue
unit_regs       every register access against a model of the register semantics,
                a CORRECTED wrap past 2^32, snapshots and reads in increment cycles
unit_ram        rbl_ram_sp against the SRAM macro's own Verilog model
==============  =====================================================================

A weight tie can never occur in a backward step, because the weights of a
complete vector sum to NSYM-1, which is odd.

5. Coverage, proofs and mutants
===============================

``make coverage`` merges Verilator line and branch coverage of rtl/ over every
top-level case and fails below 90% or when a cover point of dv/tb/rbl_cover.sv
is never hit. The cover points are ETA 0, N_s at NSYM+1, both length errors,
ties held and at the R-bar boundary, recovery cases A to D, a root at alpha^0,
a selected flipped vector, fallback, no vector selected, output backpressure,
a full skid buffer and reset with words in flight. Exclusions and their
reasons are in dv/coverage/exclusions.txt.

``make formal`` proves on rbl_slot_sched that slots advance round robin, that
a stage starts only on the slot its predecessor holds, that no two stages own
a slot and that nothing is lost or duplicated, and that every word is freed
within 28 cycles when each unit finishes within 4 cycles and the output slot
is never busy for more than 3 cycles in a row. Both proofs are unbounded.

``make mutants`` applies each deliberate test bug of dv/mutants/mutants.tsv to
a copy of the tree and runs its test. A survivor must be proved equivalent
(dv/mutants/prove.sh, eqy) or waived with a reason, at most two.

6. Testbench options
====================

The cases set the plusargs below.

=======================================  ===================================================
Plusarg                                  Effect
=======================================  ===================================================
+stim=, +exp=, +cor=, +seed=             input, expected and correctable-word files, seed
+sink_pct=N, +sink_toggle                sink ready on a random N% of cycles, or toggling
+sink_stall=N, +sink_stall_at=W          one sink stall of N cycles after word W
+recover_words=, +resync_words=          words allowed to recover latency and input schedule
+src_mode=, +src_gap_pct=, +stall_*      source always valid, with gaps, paced or stalling
+src_period=                             input period of the rated source mode
+tput_check, +tput_skip=                 assert the output period after skipping words
+interp_check                            assert the stage 3 cycle count
+latency_check=0                         report latency without asserting the bound
+probe_every=N                           read counters and snapshots every N cycles
+reg_test, +snap_align                   register map test, aligned snapshot probes
+cfg_mode=                               where ETA and NS writes land
+reset_after=, +reset_mode=, +reset_*    resets in traffic
+watchdog=, +drain=                      cycle limits
=======================================  ===================================================

7. Not covered
==============

The gate-level simulation of the synthesized netlist in Icarus and place and
route have not been run. Toggle and expression coverage are not part of the
coverage target.
