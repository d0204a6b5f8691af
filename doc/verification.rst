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
The model's files of a case are kept in build/gen under a hash of the case
file, every source file of dv/model and the versions of Python, numpy, galois
and reedsolo. ``make test``, ``make coverage`` and ``make mutants`` reuse an
entry while that hash is unchanged and its files match the hashes recorded
with it, and generate the files again otherwise.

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
Correction                      at least 99% of the words listed in ``.cor`` whose status
                                beat is transferred succeed in each run, and every miss
                                is printed with seed and word index
Latency                         last-in to last-out within 1,536 or 4,096 cycles
Pacing                          beat N_s-1 accepted no sooner than ADMIT_PERIOD cycles after
                                the previous completion, an early tlast completing when it
                                is accepted or when the window opens, whichever is later
Input ready                     tready low only in reset, fill, pacing and frame-end cycles
                                and while the block is busy, and low in every fill, pacing
                                and frame-end cycle
Ready from a register           tready never changes inside a cycle, and once high it
                                stays high until a beat is accepted
Reset                           no transfer accepted or offered while i_rst_n is low, and
                                tready high in the cycle in which i_rst_n rises
APB ready                       o_pready high in every cycle with i_rst_n high
Counters                        the six counters and their shadows equal the model's
                                counts at the end, and at every probe under traffic
Watchdog                        no stream transfer for 20,000 cycles while a word is
                                owed or a beat is offered fails the run (APB accesses are
                                not progress)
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
throughput          input always valid, sink ready on a random 75% or 40% of cycles, output
                    period asserted at one word per WORD_PERIOD
rate_interp         as throughput, with error-free words at ETA_MAX and the stage 3 cycle
                    count also asserted
sink_toggle         sink ready toggling every cycle
src_stall           source stalls inside frames and then bursts, latency bound on every word
sink_stall          1,500 or 4,000 cycle sink stall under rated input, latency back within
                    the bound by the eighth word and input back on schedule within 48 or
                    32 words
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
                    repeatedly, each followed by a first beat and an APB access phase in the
                    cycle after the one in which i_rst_n rises
reset_rising        six resets of 1, 3, 2 or 6 cycles after frame ends, fills and pending
                    completions, each holding the first beat of a one-beat frame (N_s 255,
                    ETA_MAX) on the bus from cycles in which tready must be low, which must
                    be taken in the cycle in which i_rst_n rises and leave with len_err
reset_rising_full   four resets, each with a one-beat frame held through it after the block
                    refused it for four word periods with every slot full
admit_edge          completing beats first offered 60, 3 and 1 cycles before, in and 1 cycle
                    after the cycle in which the admit window opens, normal and early tlast,
                    N_s 255 and 17 or 33
complete_stall      tvalid withdrawn from a completing beat across the opening cycle, toggled
                    every cycle, and the beat before it delayed to 2 or 1 cycles before the
                    opening
early_full          one-beat and other early-tlast frames and long late tlast while a sink
                    stall fills the block, first beats refused, then one-beat frames at full
                    rate, each completion pending for up to ADMIT_PERIOD-3 cycles
reset_held          reset while a completing beat waits, on the bus or as a pending
                    completion, 4 cycles before and in the opening cycle
reset_drop          reset while a late-tlast frame drops its beats, 20 beats into 40 extra
                    beats, then the stimulus replayed from the start
reset_snapshot      snapshot with all six counters nonzero, checked against the model, then a
                    reset with the block idle and every shadow read as zero after it
tuser_later         every beat after the first of a frame carries a random tag other than the
                    frame's own, in frames with early and late tlast too
src_wobble          random tdata, tuser and tlast in every cycle in which a waiting beat
                    meets tready low, with a sink stall that fills the word slots, normal,
                    early and late tlast and several ETA values
==================  ============================================================================

The sink_stall cases allow fewer words for the input to return to its
schedule than the 63 words of the specification's bound (section 4.4),
because the bound takes the whole stall as input lag while the word slots
and the output buffer absorb part of it. ``make test`` prints 36 words for
RS(255,239) and 17 for RS(255,223) (``input back on schedule from frame``,
counted from the stall frame). A design that keeps the bound can therefore
still fail these cases.

The input ready check (dv/tb/rbl_input_check.sv) is written from the input
stream rules of the interface. It follows the frame position, N_s from the NS
writes on the APB bus, the completion cycles and the words in flight at the
ports. Between frames it requires tready to rise exactly in the cycle that the
interface gives for an otherwise idle block, unless four or more words are in
flight or the word two frames back has not yet started stage 3. The start of
stage 3 is the one internal event it reads. In those two situations it
allows tready to stay low. After that start it allows tready low up to and
including the third cycle, one cycle past the rise that the interface gives,
so that rise is not checked to the cycle. The four cases above
drive random tdata, tuser and tlast in every cycle without tvalid, and each
fails when its situation is not reached (beat N_s-1 taken at the opening, an
early tlast pending, a stall in the opening cycle, an early tlast followed by
a first beat refused with four words in flight, or a held reset of each
kind).

4. Unit testbenches
===================

The hardest units have testbenches of their own, driven by model vectors.

==============  =====================================================================
Check           What it covers
==============  =====================================================================
unit_interp     q0 and q1 of every vector, vanishing at every point, every Gray step
                at ETA_MAX, forward-step weight ties, the cycle count of every
                iteration against section 5 of the specification, backpressure,
                reset in mid-word, word inputs random from the second cycle
                after ``i_start``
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

``make formal`` also runs the proofs of the soft-output Viterbi decoder in
dv/formal/rbl_sova_credit.sby and rbl_sova_stream.sby, at K = 3, L = 8,
U = 8 and a FIFO of 8, and a random Verilator run of the same harness. All
of them close by k-induction: the step pipe, the FIFO bound, the credit wait,
no LLR ahead of its step, the flush, the exact count of LLRs on each tlast
beat, the drain, the last LLR within L + U + 64 cycles of tlast with the sink
always ready, the quiet drain, and the lane and value of every LLR from the
FIFO input to the port. Four runs check that bounds one tighter fail and that
a picked LLR off the first lane is reached. On rbl_slot_sched it proves that
slots advance round robin, that
a stage starts only on the slot its predecessor holds, that no two stages own
a slot and that nothing is lost or duplicated, and that every word is freed
within 28 cycles when each unit finishes within 4 cycles and the output slot
is never busy for more than 3 cycles in a row. Both proofs are unbounded.
The scheduler is generic in STAGE_COUNT and SLOT_COUNT, and the proofs run at
4 stages and 4 slots, the values of both blocks: rbl_ctrl and rbl_bch_ctrl
instantiate it with those parameters, so the proofs cover the word slots of
the Reed-Solomon block and the codeblock slots of the BCH decoder alike. Its
properties also run as concurrent assertions in every simulation of both
blocks. The safety task was also run once at 3 stages and 4 slots, 5 and 4,
and 5 and 8, outside ``make formal``.

``make mutants`` applies each deliberate test bug of dv/mutants/mutants.tsv to
a copy of the tree and runs its test. It accepts a survivor only when the
row's result marks it equivalent or waived with a reason, and at most two
rows may be waived. Two rows are waived, m82 and m97 of the soft-output
Viterbi decoder, each equal to its original by a SymbiYosys miter that eqy
cannot express. The equivalence proof is not part of ``make mutants``.
It is run by hand with dv/mutants/prove.sh, which has eqy compare the unit
with and without the fault for the parameter values given on its command
line. The one Reed-Solomon row marked equivalent, m29 in rbl_sorter, was
proved for NSYM = 16 and for NSYM = 32 (``prove.sh m29 -G NSYM=32``, 47
minutes).

The table holds 30 rows for each block, drawn by ``draw.py --block lcc``,
``draw.py --block bch`` and ``draw.py --block sova``, half in control logic,
with rows drawn again where a line left the RTL, and eight further BCH rows
(m98 to m105) drawn for the units that revision 2 changed. A soft-output
Viterbi row is proved in that block's design, read from rtl/rbl_sova.f. A BCH row is proved in the
BCH design around it, read from rtl/rbl_bch.f with the row's file swapped.
``prove.sh`` can prove at another top (``-t``), leave named nets unmatched
(``-u``), take out-of-range reads as zero (``-z``) and run Yosys
equiv_induct instead of eqy (``-e``). The BCH rows marked equivalent were
proved by hand with the commands given in their result column, in 1 to 23
minutes each. m59 changes a branch of rbl_bch_interp_coef that no binary
codeblock reaches, because each toggle changes the parity of the test vector
and with it w_0 - w_1, so a unified iteration never grows the polynomial its
backward step divided. The unit test of the interpolator therefore also runs
16 codeblocks whose points come from words over GF(2^6), which take that
branch. m41 is killed by the assertion
a_slot_owner_only of the BCH testbench, which checks that only the stage that
owns a slot enables its array.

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
+reset_after=, +reset_mode=, +reset_*    resets in traffic, ``held`` with a waiting
                                         completing beat, ``rising`` and ``rising_full``
                                         with a first beat held through reset (not with
                                         +src_wobble)
+reset_in=drop                           fail unless a reset met a frame dropping beats
+reset_snapshot                          snapshot before each reset in traffic, and fail
                                         unless one of all-nonzero counters is followed by
                                         a shadow check after its reset
+edge_mode=window|stall                  completing beats placed around the window opening
+src_garbage                             random payload in every cycle without tvalid
+src_wobble                              random payload in every cycle of a beat with tready
                                         low, the true beat when tready is high
+input_full                              require an early tlast before a refused first beat
+watchdog=, +drain=                      cycle limits
=======================================  ===================================================

7. Gate-level simulation
========================

``make gls`` simulates the RS(255,239) netlist written by ``make synth``
(1_2_yosys.v in the synthesis work folder) in Icarus Verilog 13, with the
standard-cell models of the PDK under -gno-specify and the Verilog model of
the SRAM macro RM_IHPSG13_1P_256x16_c2_bm_bist. It fails when the netlist is
missing or older than any file of the build's RTL. The testbench top in
dv/gls has its own scoreboard, because rbl_tb_pkg, which the Verilator top and
its checkers import, does not compile in Icarus. Its port checks are those of
the Verilator tops (dv/tb/rbl_tb_port_check.sv), compiled with RBL_GLS. It
drives the netlist
through the AXI4-Stream source and sink and the APB4 master of dv/tb,
compiled with RBL_GLS defined, so that their errors are counted in
rbl_gls_pkg. The source waits for tready on every beat and inserts random
gaps, and the sink is ready on a random 75% of cycles, both from sequences
seeded by +seed=. The source and the APB4 master are built with UNKNOWN_IDLE
cleared, so that no input is driven unknown.

The case is lcc_255_239_gls, which ``make test`` also runs in Verilator. Its
five words are listed below.

====  ==============================================  ============================
Word  Content                                         Expected outcome
====  ==============================================  ============================
0     clean codeword                                  success, count 0
1     five symbol errors                              success, count 5
2     t+1 errors, one removed by flipping rank 1      success, vector 3, count 9
3     t+NSYM errors                                   fallback
4     three errors, N_s = 200, NS written before it   success, count 3
====  ==============================================  ============================

Every flip-flop and SRAM word starts unknown. i_rst_n is held low for 16
cycles while an input beat and an APB write are offered, and the case then
runs twice. Pass 1 starts right after this reset, and pass 2 follows a second
reset of 16 cycles with the block idle. Both passes must be bit-exact, and an
unknown bit of tdata, tuser, tlast or a register read counts as wrong.
Registers whose old value the RTL discards at the first step of a word are
reset for this reason: the syndromes and change count of rbl_outcheck, the
root count of rbl_select and the held terms of rbl_interp_stream. Synthesis
can map such a discard to logic that reads the old value on both sides of
the choice, which a zero-delay simulation cannot resolve from an unknown
start. The checks are listed below.

============================  =========================================================
Check                         Rule
============================  =========================================================
Unknown control outputs       o_s_axis_tready, o_m_axis_tvalid, o_m_axis_tlast, o_pready
                              and o_pslverr are 0 or 1 at every falling edge from the
                              first cycle with i_rst_n high to the end, and the first
                              unknown value ends the run
Reset                         tready, tvalid and pready low in reset after its first edge,
                              and tready high in the cycle in which i_rst_n rises
Registers after reset         STATUS, ETA, NS, BUILD_CODE and BUILD_FIELD at their reset
                              values after each reset, the access phase of the first read
                              in the cycle after the one in which i_rst_n rises
Beat comparison               every output beat (tdata, tuser, tlast) of both passes
                              equals the model's, with no missing or extra beat
Stable output                 tdata, tuser and tlast held while tvalid is high and
                              tready low
APB                           no wait state and no PSLVERR on any access
Counters                      the six counters equal the model's counts after each pass
Watchdog                      no stream transfer for 1,536 cycles while a word is owed
                              or a beat is offered, or a run over 100,000 cycles
============================  =========================================================

The run ends with one line per pass, giving the words out and the words that
were bit-exact, a line with the unknown bits seen, a line with the cycles
simulated, then ``TEST PASSED`` or ``TEST FAILED``. vvp exits nonzero on a
failure. The plusargs +seed=, +reset_cycles=, +sink_pct=, +src_gap_pct=,
+watchdog= and +max_cycles= can be given in GLS_ARGS.

The results of ``make gls`` on the netlist of ``make synth`` are given below.

=============================  =========================================
Result                         Value
=============================  =========================================
Pass 1 (from X)                5 of 5 words bit-exact, counters equal
Pass 2 (after reset)           5 of 5 words bit-exact, counters equal
Unknown data bits              none in the output beats and register
                               reads of either pass
Unknown control outputs        none
Cycles simulated               6,163
Wall time of the simulation    62 s on a shared machine
=============================  =========================================

The telecommand BCH decoder has a gate-level run of its own. ``make gls-bch``
simulates the netlist of ``make synth-bch`` (1_2_yosys.v of rbl_bch_top in
the bch folder of the synthesis work folder) with dv/gls/run_bch.sh and the
testbench top rbl_bch_gls_tb. The decoder has no SRAM macro, so only the
standard-cell models are compiled. The run fails when the netlist is missing
or when any file of rtl/rbl_bch.f is newer than the flow's first read of the
RTL. It uses the same bus-functional
models, seeds, sink and source settings as the Reed-Solomon run. The checks
of control outputs, reset and progress are placed in rbl_tb_port_check, which
the top-level testbenches of both blocks share, and the file reading in
rbl_gls_pkg. The constants of the RTL packages reach the gate-level
testbenches through dv/gls/gls_constants.py, which has slang elaborate the
packages and writes their values into a package that Icarus can read.

The case is bch_gls, which ``make test`` also runs in Verilator. Its seven
codeblocks are listed below.

=========  ==================================================  ============================
Codeblock  Content                                             Expected outcome
=========  ==================================================  ============================
0          clean codeword                                      success, vector 0
1          two errors, one at a flip candidate in S            success, vector 3, 2 changes
2          every reliability at 15, three changes needed       fallback on soft distance 45
3          one error on a weak bit                             success, vector 0, 1 change
4          ETA 1 written before it, three errors that leave    fallback, no vector selected
           no vector within one bit of a codeword
5          two errors, one at the R-bar candidate e = 1,       success, vector 1, 2 changes
           ETA 1
6          noise-free tail sequence, ETA 1 and TAIL_LIMIT      tail, no vector selected
           1023 written before it
=========  ==================================================  ============================

The run starts from the unknown state, holds i_rst_n low for 16 cycles while
a beat and an ETA write are offered, and plays the case once. Every output
beat of that one pass must be bit-exact. The checks of the table above apply
to it, except that the registers read after reset are STATUS, ETA,
CHANGE_LIMIT, SOFT_LIMIT, TAIL_LIMIT, BUILD_CODE and the seven counters,
again with the first read in the first cycle out of reset. A setting of the
stimulus is written only when it differs from the value in force, and is
read back, so the case makes two register writes. The watchdog fails the run after 2,048
cycles without a stream transfer while a codeblock is owed or at cycle 20,000. The results on the netlist of
``make synth-bch`` (35,536 cells, 4,219 flip-flops) are given below.

=============================  =========================================
Result                         Value
=============================  =========================================
Codeblocks (from X)            7 of 7 bit-exact, 56 beats compared
Counters                       all seven equal to the ``K`` line
Unknown data bits              none in the output beats and register
                               reads
Unknown control outputs        none
Cycles simulated               1,704
Wall time of the simulation    10 s on a shared machine
=============================  =========================================

8. Telecommand BCH decoder
==========================

8.1 Environment
---------------

The telecommand BCH decoder has a top-level testbench of its own,
rbl_bch_tb_top (file list dv/tb/rbl_bch_tb.f), built on the same AXI4-Stream
source and sink, APB4 master and reporting package as the Reed-Solomon
testbench. The model's generator dv/model/bch_gen.py writes the input beats
and register writes of a case (``.stim``) and its expected output beats,
per-codeblock facts and final counters (``.exp``). The runner treats a case
file with ``"block": "bch"`` as a BCH case. It builds rtl/rbl_bch.f with the
BCH file list, generates through the same cache as the Reed-Solomon cases and
reports the same way. ``--block bch`` or ``--block lcc`` selects one block.

The testbench does not rely on the expected file alone. It forms the hard
bits, the reliabilities and the flip candidates of every codeblock from the
LLRs it sends, and decodes them with a brute-force Chase decoder of its own.
That decoder flips the candidates of each test vector in Gray order, decodes
every vector within one bit of a codeword (found from the remainder by g(x)
and a table of single-bit remainders), and keeps the codeword of least soft
distance, a tie going to the earlier vector. It then forms the soft distance
of the received codeblock to the tail sequence, with the filler counted on
the side its hard decision favours, gives the tail verdict and applies the
limits in force for the codeblock. It agrees with the selection rule of the
specification because a vector qualifies exactly when it lies within one bit
of a codeword.

8.2 Checks on every codeblock
-----------------------------

The checks below run on every codeblock of every BCH case.

==============================  ==========================================================
Check                           Rule
==============================  ==========================================================
Beat comparison                 every output beat (tdata, tuser, tlast) equals the model's
Model record                    the hard bits, reliabilities and candidates of the ``W``
                                line equal those the testbench forms from the sent LLRs
Brute-force Chase               the status beat and the information bits equal those of
                                the testbench's own decoder
Verdict                         exactly one of success, fallback and tail is set
Success                         fallback, tail and reason are 0, and the 56 information bits,
                                re-encoded by the testbench's CCSDS encoder, give a
                                codeword that differs from the hard bits in exactly
                                change_count positions whose reliabilities sum to
                                soft_distance, both within the limits of the codeblock
Fallback, tail                  the information bits equal the hard bits, and a tail has
                                reason 0
Status fields                   filler equals the received filler bit, len_err equals the
                                length error of the sent beats, bits 31:28 and
                                tdata[31:8] of information beats are zero
Order                           codeblocks leave in the order they entered, with the tag
                                of their first beat on every beat, none lost or duplicated
Latency                         at most 1,024 cycles from the accepted completing beat
                                (beat 7 or an early tlast) to the transferred status beat
Output stream                   tdata, tuser and tlast held, and tvalid kept high, while
                                tvalid is high and tready low
Input ready                     the rules of section 8.3
Reset                           tready, tvalid and pready low in every cycle with i_rst_n
                                low, pready high in every other cycle
Counters                        the seven counters and their shadows equal the ``K`` line
                                at the end, or the model's counts of the codeblocks sent
                                after the last reset
Watchdog                        no stream transfer for 5,000 cycles while a codeblock is
                                owed or a beat is offered, or the case's +max_cycles
                                reached, fails the run
==============================  ==========================================================

The limits of a codeblock are the ETA, CHANGE_LIMIT, SOFT_LIMIT and
TAIL_LIMIT values written before its first beat. The latency check is turned off only in the
cases whose sink stalls for longer than the bound.

8.3 Input ready rule
--------------------

dv/tb/rbl_bch_input_check.sv follows the input stream at the ports: the beat
position, the completion cycle K of every codeblock (an early tlast completing
at the later of its own cycle and K_prev + 240), the fill cycles and the
codeblocks in flight (first beat accepted, status beat not yet transferred).
It requires tready low in every fill cycle and in every cycle before
K_prev + 240 with beat 7 next, and high in every other cycle of a codeblock,
including the beats dropped after a late tlast and beat 7 from K_prev + 240
on. tready must not change inside a cycle, and once high must stay high until
a beat is accepted.

The wait for a free codeblock slot before a first beat depends on events
inside the block, so it is checked loosely. tready may be low before a first
beat while any codeblock is in flight. Once none is, it must be high from
INGEST_TAIL + 2 cycles after the end of the previous codeblock and from two
cycles after the last status beat.
The first cycle out of reset is covered by this rule. The check therefore
does not show that a block with a free slot raises tready in time. The
throughput case with the paced source covers that for the rated rate, and the
run prints the refused cycles with fewer than four codeblocks in flight and
the longest wait. Such waits were seen in two situations that the interface
does not name: after an early tlast, until its pending completion (up to 232
cycles in len_early), and after a sink stall with three codeblocks in flight,
while the previous codeblock waits to leave ingest (about 100 cycles in
backpressure).

8.4 Reset in traffic
--------------------

``+reset_at=`` lists the cycles, counted from the start of the simulation, at
which the stimulus player resets the block. A beat on offer is withdrawn at
that cycle. The reset lasts one to six cycles, while a first beat and an ETA
write are offered, neither of which may be taken. An APB read of ETA has its
access phase in the first cycle out of reset, and the first beat of the next
codeblock is offered in that cycle and must be accepted there. The registers,
the counters, the shadows and STATUS are then read and must hold their reset
values or the counts since the reset.

The reset cuts the codeblock being sent, whose remaining beats are not sent,
and loses every codeblock whose status beat has not been transferred. The
stimulus then continues with the next codeblock. Every codeblock is decoded
from its own beats and the settings in force, so the expected file of the
case serves unchanged: the scoreboard skips the entries of the lost
codeblocks, and the final counters are counted from the model's status beats
of the codeblocks sent after the last reset instead of the ``K`` line. When
the settings in force differ from the reset values they are written again
after the reset checks, and no first beat is then due in the first cycle.

8.5 Measurements
----------------

Every run prints the measurements below, and ``run_tests.py`` copies the
latency and the output period into its summary line.

============================  ================================================  ============
Measurement                   Definition                                        Target
============================  ================================================  ============
latency max                   largest number of cycles from the accepted        1,024
                              completing beat to the transferred status beat
throughput                    cycles between the status beats of the fifth      256
                              and the last codeblock, divided by their number
input period                  the same over the completing beats, with the      256
                              paced source
lag max                       largest delay of a paced beat behind its          none
                              schedule, after the fourth codeblock
============================  ================================================  ============

With ``+tput_check`` a case fails when the target is missed. With the source
always valid the output period is checked. A source paced at one beat every
32 cycles caps the output at its own rate, so the paced case checks the input
period instead. It rises above 256 only when the block holds the source back
for good, and the latency bound, checked on every codeblock, then keeps the
output up with the input.

8.6 Cases
---------

The BCH cases (dv/tests/cases/bch_*.json) are listed below. All run with
random initial state and assertions on, at fixed seeds.

======================  ====================================================================
Case                    What it adds
======================  ====================================================================
smoke                   a mix of clean, error, tie, candidate, undecodable, AWGN and random
                        codeblocks, sink ready on a random 50% of cycles
review_b1               the codeblock of finding DR-B1 and DR-B2 at ETA 1, and systematic
                        candidates toggled back after a later transformation
review_b3               30 AWGN codeblocks from a source paced at one beat every 32
                        cycles, sink 25% random, input period asserted (DR-B3)
review_b4               hard-decision input with one error at ETA 0, CHANGE_LIMIT 1 and
                        SOFT_LIMIT 1023 (DR-B4)
ties                    every magnitude equal, at four reliabilities and two ETA values
ties_filler             set LLRs with every information bit at 0 or at -16, every bit at
                        magnitude 1 and the filler at 0, and equal reliabilities on the
                        neighbouring bits p = 7, 8 and 9 across a beat boundary, at ETA 1,
                        2 and 4
eta                     clean, error and AWGN codeblocks at ETA 0 and ETA 4
rbar_cand, s_cand       decoding needs a flip candidate in R-bar (e = 0, 1, 2), or in S
toggled_back            the selected vector has an S candidate transformed and toggled back
error_e0                an error at e = 0, at ETA 4 and 0
chien_edges             set LLRs with an error at the first Chien step (e = 62) and at
                        e = 3 and 7, and flip candidates at e = 62 and e = 3, at ETA 0, 1, 2
                        and 4
parity_error            errors on the complemented parity bits
filler_error            the filler bit received as 1
undecodable             no vector qualifies, at ETA 4 and 0
one_error_one_vector    exactly one vector within one bit of a codeword
fallback                each limit reason (no vector, change count, soft distance)
fallback_remainder      fallback with a nonzero remainder
tail                    the noise-free CCSDS tail sequence at every ETA 0 to 4, reported
                        as a tail
tail_noise              the tail sequence with noise at 6 and 3 dB, ETA 4 and 2, each
                        reported as a tail
tail_modes              the noise-free tail in both CCSDS modes, with TAIL_LIMIT 0 and 1023
tail_operating          noisy tails at 5.0 dB at ETA 4 and in the error-correcting mode,
                        and valid AWGN codeblocks in that mode
near_tail               the codeword three code bits from the tail, clean at every ETA and
                        in the error-correcting mode, and with one error toward the tail
review_b6               one error at e = 0, 1 or 2 as candidate 0, ETA 1 to 4, and the
                        all-zero codeword of DR-B6
review_b7               two errors in the error-correcting mode, a fallback and not a
                        tail (DR-B7)
review_b8               the codeword of DR-B8 with two errors toward the tail, decoded,
                        and a soft fallback at the reset limits
review_b9               the codeblock of DR-B9, vector 3 beating vector 1
not_first               the first qualifying vector miscorrects and a later one wins, ETA
                        2 to 4
distance_tie            two qualifying vectors reach different codewords at equal soft
                        distance, and the earlier wins, ETA 2 to 4
rank_flip               the selected vector flips candidate 2 (vectors 4 to 7) or
                        candidate 3 (vectors 12, 14, 15)
sf_root                 errors on candidates 0 to 2 in S, so vectors 4, 6 and 10 reach the
                        fourth case of equation (2) in the evaluator and tie with vector 2
len_early, len_late     tlast early by 1 to 7 beats, and late by 1 to 40 beats, with
                        counter probes while completions are pending
registers               settings changed between codeblocks, the register test
                        (+reg_test) before the traffic, counter probes under traffic
cfg_in_block            the settings of the next codeblock written inside the current one
ccsds_detect            CHANGE_LIMIT 0, the CCSDS error-detecting mode
ccsds_correct           ETA 0, CHANGE_LIMIT 1 and SOFT_LIMIT 1023, the error-correcting mode
awgn                    75 AWGN codeblocks at 4, 5 and 6 dB, source gaps, sink 30% random
throughput              30 AWGN codeblocks, source always valid, sink 25% random, output
                        period asserted
latency                 S candidates, undecodable and toggled-back codeblocks at ETA 4 from
                        the paced source, sink 25% random
reset                   two resets in traffic, each followed by a first beat and an APB
                        access in the first cycle out of reset
reset_output            the same from the paced source, each reset inside an output
                        packet, with late-tlast codeblocks
reset_fill              resets while ingest fills after an early tlast with the completion
                        pending, while beat 7 is held for pacing, and while a finished
                        codeblock waits for its completion, two of them followed by a
                        one-beat codeblock in the first cycle out of reset
reset_drop              resets while ingest drops the beats after a late tlast and while
                        beat 7 is held for pacing
random_llr              280 codeblocks of random LLRs and AWGN at 2.5 dB, ETA 0 to 4, open,
                        reset and tight limits
backpressure            sink stalls of up to 1,500 cycles, source gaps, a refused beat's
                        payload changed in every waiting cycle, length errors
sink_toggle             sink ready every other cycle, random payload without tvalid
skid_stall              40 AWGN codeblocks, source always valid, sink stalls of up to 1,200
                        cycles, so a status beat waits in the skid buffer while the pipeline
                        fills behind it with six codeblocks in flight (DR-B5)
======================  ====================================================================

The register test reads every reset value, writes every value of ETA and
CHANGE_LIMIT, checks PSLVERR for values out of range, merged byte strobes of
SOFT_LIMIT and TAIL_LIMIT, read-only offsets (the seven counters and their
shadows among them) and unmapped offsets, and writes with every PPROT value.

8.7 Testbench options
---------------------

The BCH cases set the plusargs below.

=======================================  ===================================================
Plusarg                                  Effect
=======================================  ===================================================
+stim=, +exp=, +seed=                    input and expected files, seed
+src_mode=always|rated|gaps              source always valid, paced, or with random gaps
+src_period=N                            cycles per beat of the paced source (32)
+src_gap_pct=, +src_gap_max=             chance and longest length of a gap
+src_garbage, +src_wobble                random payload without tvalid, or while a beat waits
+sink_pct=N                              sink ready on a random N% of cycles
+sink_mode=toggle|stalls                 ready every other cycle, or random stalls
+sink_stall_every=, +sink_stall_max=     mean spacing and longest length of a stall
+cfg_mode=in_block                       next settings written inside the current codeblock
+reset_at=C1,C2                          resets at the given cycles
+reset_in_output                         each reset waits for an output packet in progress
+probe_every=N                           snapshot, shadows, counters and STATUS read about
                                         every N cycles under traffic
+input_trace                             print the long waits for a first beat
+tput_check, +tput_skip=                 assert the period after skipping codeblocks
+latency_check=0                         report latency without asserting the bound
+reg_test                                register test before the traffic
+watchdog=, +max_cycles=, +drain=        cycle limits
=======================================  ===================================================

8.8 Results
-----------

``python3 dv/run_tests.py --block bch --jobs 1`` ran the 49 BCH cases and the
BCH checks on the RTL of revision 2. The results are given below.

=============================  ==============================================
Result                         Value
=============================  ==============================================
Cases passed                   48 of 49
Case failed                    fallback_remainder: the generator finds no
                               codeblock that falls back with a nonzero
                               remainder, because the candidate of a
                               qualifying vector is always a codeword
Codeblocks checked             965 transferred (831 successes, 98 fallbacks,
                               36 tails), every one equal to the model and to
                               the brute-force Chase decoder
Largest latency                322 cycles at sink 25% (bound 1,024), 495
                               cycles after an early tlast whose completion
                               was pending
Output period, source burst    239.9 cycles per codeblock (target 256)
Input period, paced source     256.0 cycles per codeblock, no beat held
                               behind its schedule (target 256)
unit_bch_interp                2,931 codeblocks and 20,247 vectors, no error,
                               o_done at most 174 cycles after the start
                               (budget 220)
gain_correction_bch            10,002 of 10,002 codeblocks decoded to the
                               Chase-2 pick
gain_fixed_point_bch           41 fixed-point against 38 floating-point
                               failures of 5,000 at 5.00 dB (3.8 allowed)
=============================  ==============================================

8.9 Coverage
------------

``make coverage`` also builds the BCH testbench with coverage and runs every
BCH case on it. The BCH RTL and the modules it shares with the
Reed-Solomon block are reported apart from that block, counted over the BCH
cases only. The run fails when lines or branches fall under 90% or when a cover
point of dv/tb/rbl_bch_cover.sv is never hit. The cover points follow the
cases of section 8.6: reliability ties (followed from the input port),
ETA 0 and 4, successful vectors that flip the candidate at e = 0, 1 or 2 or
one in S, or candidate 2 or 3, a transformed candidate toggled back, a tie of
soft distance that the earlier vector keeps and a later vector that wins,
corrections at e = 0 and on parity bits, the filler received as 1, no vector
at ETA 1 or more, exactly one error in a flipped vector at ETA 4, fallback
reasons 0, 2 and 3, tails decided against a candidate and by TAIL_LIMIT, a
no-vector fallback that is not a tail, both length errors, register writes
between and inside codeblocks, the two CCSDS modes, backpressure that
reaches the input, and a reset in traffic followed by a beat and an APB
access in the first cycle after it. Reason 1 cannot occur, because the
candidate of a qualifying vector is always a codeword. The cover points, the
exclusions and the measured figures are given in "Rabaul-LCC Coverage",
sections 2 to 4.

8.10 Interpolation and selection unit test
------------------------------------------

``unit_bch_interp`` (dv/unit/bch_interp, run by ``make test``) drives
rbl_bch_interp and rbl_bch_select together from a vector file that
gen_bch_interp_vectors.py writes (seed 1, 3,000 codeblocks of ten kinds, 16
of them with points from words over GF(2^6)). The generator interpolates as
the specification states, in code of its own, and finds the candidate of
every vector by hard decoding of the test vector. It also evaluates each
qualifying vector by the selection rule and equation (2) and requires the
two candidates to agree. Reliabilities are drawn uniformly or from two
levels, so soft distances tie. The testbench models the slot array of stage
3 (one-cycle read, data held) and checks the items below.

=====================  ==========================================================
Port                   Check
=====================  ==========================================================
vector port            index, last flag, weights differ, S_F, q0, q1 and the
                       P_e factors of every vector
o_eval_*               one pulse per vector in order, before o_done,
                       qualification, and the change count and soft distance of
                       every qualifying vector (0 for the others)
selection              the vector of least soft distance with ties to the lower
                       v, its q0, q1, S_F, c_0 .. c_2, change count and soft
                       distance, held from o_done until the next start, all zero
                       when no vector qualifies
timing and reset       o_done within 220 cycles of the start, vectors held back
                       at random in stall blocks, resets in mid-codeblock
=====================  ==========================================================

The run fails when no codeblock needs L'Hopital's rule at an R-bar point,
none selects a vector after the first qualifying one, none has a tie of soft
distance, or no reset is followed by a start in the first cycle after it.

9. Soft-output Viterbi decoder
==============================

9.1 Environment
---------------

``rbl_sova_tb_top`` drives ``rbl_sova_top`` with the shared AXI4-Stream
source and sink, the shared APB master, the shared clock, port checks and
watchdog, and the shared reset and register tasks of ``rbl_tb_host``. The
stimulus and expected files come from ``dv/model/sova_gen.py``, which runs
the model of ``dv/model/sova_block.py`` (written from the specification) on
the case file, and are read with the shared expected-file functions. The
formats are given in ``dv/model/README.rst``.

9.2 Checks
----------

Every output beat is compared bit for bit with the expected file, in order.
For every stream the testbench checks that N steps give exactly N LLRs, that
tuser is 8 on every beat but the last, that the last beat has tlast and its
unused lanes zero, and that the LLRs owed never exceed what the credit
allows (FIFO depth plus the beat registers). After a reset the beats already
transferred must be a prefix of the expected beats of that segment. At the
end the testbench waits for STATUS.idle and compares every counter and
STATUS with the model. The port checks cover tready, tvalid and pready
while the reset is low, known control outputs out of reset and payload held
while a beat waits. A requested slip is written with the source idle and
the sink ready for 32 cycles, and between streams only after STATUS.idle.

9.3 Measurements
----------------

With the source always valid and the sink always ready the testbench prints
the latency from the beat that holds a step's last symbol to the beat that
carries its LLR, and fails above L + U + 32 = 128 cycles, and the cycles from
the tlast beat in to the tlast beat out, failing above 160. Cases with
``+tput_check`` hold the source always valid and the sink ready on a random
25% of cycles. Every stream of at least 256 steps without a source gap or a
reset is measured from its first beat to its tlast beat, both counted, and
the case fails when a stream takes more cycles than the bound of the
Soft-Output Viterbi Decoder Specification, section 5, or when a rate of the
case has no measured stream. The log names the rates measured and checked
and gives each stream's steps, slips, cycles and margin.

9.4 Cases
---------

The cases are listed below. Each is a file ``dv/tests/cases/sova_*.json``.

=====================  ==========================================================
Case                   Content
=====================  ==========================================================
sova_phases            both pairings and every puncturing phase of every rate,
                       aligned by requested slips
sova_rates             back-to-back streams of every rate with rate, G2_INVERT and
                       OUT_GAIN changes between them
sova_one_step          one step with both symbols erased (LLR 0), one-step
                       streams, an incomplete last step
sova_lengths           lengths not a multiple of eight, one-symbol last beats,
                       tuser noise on beats without tlast
sova_all_erasure       every symbol erased
sova_saturated         -16 and 15 symbols with errors
sova_ties              equal path metrics at the ML state's decision
sova_slip_mid          requested slips in mid-stream, before a first step and
                       between streams
sova_autosync          lock from both pairings and all eight phases of rate 7/8
                       with LOCK_WINDOW 32
sova_lock_loss         a segment of wrong pairing or phase, loss and regain of
                       lock
sova_sink_stall        sink stalls of 400 cycles, longer than the FIFO, in
                       mid-stream and at tlast
sova_mid_writes        settings writes after a stream's first beat, PSLVERR
                       writes, reads, SNAPSHOT
sova_reset             reset in mid-stream and during a stall, then a beat and
                       an APB access in the first cycle after reset
sova_long_stream       one stream of 66,000 steps, past the 16-bit step counter
sova_random_r0 .. r4   long noisy streams of each rate with backpressure
sova_throughput        long noisy streams of rates 2/3, 3/4 and 5/6 with the
                       source always valid and the throughput checked
sova_slip_edges        a SLIP write during the flush, dropped, and a requested
                       slip on the step of an automatic one
sova_slip_last_symbol  a slip due at the only symbol left at a stream's end,
                       dropped
sova_short_*           streams of 1 to 9 steps back to back at every rate and
                       pattern position, and short streams waiting for credit
sova_slip_*, sova_auto_slip_*, sova_reset_slip
                       slips before a first beat, at period boundaries, during
                       the flush at every rate, on and next to the step of an
                       automatic slip, past a stream's end, after a reset
sova_sync_*, sova_autosync_off, sova_lock_threshold, sova_window_*
                       synchronizer settings per stream, a wrong pairing with
                       AUTO_SYNC 0, counts at the threshold, windows of 4,095
                       and windows that end on a stream's last position
sova_first_beat_settings, sova_register_fields, sova_gain_extremes,
sova_snapshot_busy     settings after a first beat that forms no step, unnamed
                       bits, OUT_GAIN 0, 1 and 63, SNAPSHOT while counting
sova_reset_credit_full, sova_reset_one_beat
                       reset with the FIFO full and the credit spent, and a
                       one-beat stream in the first cycle after reset
sova_idle_after_drain  STATUS.idle right after a burst drain (DR-S8)
sova_step_wrap         65,700 steps with slips across step 65,536
=====================  ==========================================================

9.5 Checks of the model and units
---------------------------------

``sova_model`` runs the model's own tests: the encoder and puncturing order
of every rate, exact decoding of noise-free streams, equality with the
textbook full-traceback Viterbi decoder of ``dv/model/sova_ref.py`` and
agreement with its max-log-MAP decoder, the LLR 0 of an erased one-step
stream, N LLRs for N steps and a reset in mid-stream.
``gain_agreement_sova`` counts the LLR signs that equal the full-traceback
decoder on 10^6 bits at rate 1/2 and 7/8, and ``gain_fixed_point_sova``
compares the bit errors of the fixed-point and floating-point models there.
``unit_sova_acs`` checks the add-compare-select unit and its best-state tree
against a reference of its own at K = 7 and 4, ``unit_sova_update`` the
survivor memory and the reliability update driven by the model's decisions
and metric differences, with a behavioural delay line, at L = 64, U = 32
and L = U = 8, and ``unit_sova_regs`` every register, PSLVERR case, the
settings banks, the snapshot and a counter wrap. ``unit_ram`` compares the
behavioural model of ``rbl_ram_sp`` with both macro models.

9.6 Coverage and gate-level run
-------------------------------

``make coverage`` builds the soft-output Viterbi testbench with coverage and
runs every SOVA case. The test plan's cover points are in
dv/tb/rbl_sova_cover.sv: every rate and phase, each kind of slip and of
dropped slip, lock gained, lost and cleared, automatic slips, the FIFO full
and a flush step waiting for credit with the sink stalled, resets in a
stream and first-cycle beats and accesses. ``make gls-sova`` runs the
netlist of ``make synth-sova`` in Icarus from X on ``sova_lengths``, through
dv/gls/rbl_sova_gls_tb.sv, and checks every control output after reset,
every beat, the counters, their shadows and STATUS. It takes no slip or
reset stimulus.

10. Not covered
===============

Layout runs unit by unit (``make pnr``), and its state is given in the
README. The gate-level simulation runs the synthesized netlist with zero
delays, without the layout or its timing, and no routed netlist is
simulated. Toggle and expression coverage are not part of the coverage
target.
