==================================================
Rabaul-LCC Soft-Output Viterbi Decoder Specification
==================================================

1. Design
=========

``rbl_sova_top`` is the inner decoder of the CCSDS concatenated telemetry
scheme. It decodes the convolutional code of the CCSDS recommendation "TM
Synchronization and Channel Coding" (section 3, the basic rate-1/2 code and
its punctured rates) from soft channel symbols, and gives for every decoded
bit a signed 5-bit LLR in the lane format of the Reed-Solomon block. The
algorithm is the two-step soft-output Viterbi algorithm. The first step is a
Viterbi decoder with a register-exchange survivor memory that gives the
maximum-likelihood (ML) path L steps late. The second step runs on the
decisions and metric differences of the same steps, delayed by the delay
line, and lowers the reliability of each ML bit to the least metric
difference of any competing path that disagrees with it within U steps.

One build ships. Its parameters are given in the table below.

========================  =================================================
Parameter                 Value
========================  =================================================
Code                      rate 1/2, K = 7, G1 = 171, G2 = 133 (octal)
Rates                     1/2, 2/3, 3/4, 5/6, 7/8, per stream
States                    64
Survivor depth L          64
Update window U           32
Path metric width         10 bits, modulo
Metric difference         shifted right by DIFF_SHIFT = 1, saturated to
                          DIFF_W = 4 bits
Output FIFO               128 LLRs
Throughput                one trellis step per cycle (80 Mbit/s)
Latency bound             L + U + 32 = 128 cycles, last symbol of a step to
                          its LLR, input valid and sink ready every cycle
========================  =================================================

The block runs on one clock (``i_clk``, 80 MHz) with one synchronous
active-low reset (``i_rst_n``). The RTL takes K, L, U and the widths as
named parameters so that proofs and unit tests can run smaller instances.
Only the build above is shipped and laid out.

2. Code conventions
===================

2.1 Encoder and trellis
-----------------------

Bit i of a 7-bit encoder register r is the input bit u of i steps ago, so
bit 0 is the bit of the current step. G1 taps the delays 0, 1, 2, 3 and 6
(mask 0x4F) and G2 the delays 0, 2, 3, 5 and 6 (mask 0x6D). A step emits
C1 = parity(r AND 0x4F) and then C2 = parity(r AND 0x6D).

The state entered at step k is S_k = u_k + 2 u_(k-1) + ... + 32 u_(k-5), so
its least significant bit is the newest bit. A state s is entered from the
predecessor p = (s >> 1) + 32 d, where the decision bit d is the oldest bit
that leaves the state, and the decoded bit of the transition is s AND 1.
The encoder register of the transition is r = 64 d + s, so its branch
outputs depend on d and s alone. Butterfly j (0 .. 31) joins the
predecessors j and j + 32 to the states 2j and 2j + 1.

2.2 Puncturing and symbol inversion
-----------------------------------

The puncturing patterns of the recommendation (section 3) are given in the
table below, with 1 for a transmitted symbol. The transmitted order within a
period is step by step, C1 before C2.

======  =========  =================  =================  =========  ==========
RATE    Rate       C1                 C2                 Steps per  Symbols
                                                         period     per period
======  =========  =================  =================  =========  ==========
0       1/2        1                  1                  1          2
1       2/3        1 0                1 1                2          3
2       3/4        1 0 1              1 1 0              3          4
3       5/6        1 0 1 0 1          1 1 0 1 0          5          6
4       7/8        1 0 0 0 1 0 1      1 1 1 1 0 1 0      7          8
======  =========  =================  =================  =========  ==========

The recommendation inverts C2 of the basic code and inverts no symbol of a
punctured code. The G2_INVERT register (reset 1) therefore applies at rate
1/2 only, and C2 is never inverted at the punctured rates.

2.3 Soft symbols and LLRs
-------------------------

Every received symbol is a signed 5-bit LLR, positive favouring 0. Ingest
clamps -16 to -15, so negation never overflows. A symbol that was not
transmitted, and the missing symbol of an incomplete last step, take the
LLR 0. After un-inversion, y1 and y2 are the LLRs of C1 and C2 of a step as
the plain code sees them. The hard decision of a symbol is 1 when its
un-inverted LLR is negative.

Output LLRs are signed 5-bit values in -15 .. 15, positive favouring 0.

3. Algorithm
============

3.1 Streams and steps
---------------------

The block decodes streams. A stream starts with the first input beat after
reset or after a beat with tlast, and ends with a beat with tlast. Ingest
takes the received symbols in order into a symbol buffer and forms steps.
The pattern position is 0 at the first step of each stream and advances by
one per step, modulo the steps per period. A step takes, in order, the
symbols its pattern position transmits. Ingest forms a step in the first
cycle in which all its symbols have been accepted (a beat counts in the
cycle of its transfer), the step before it has been formed in an earlier
cycle and a credit is available (section 4.3). At tlast a last step that lacks
symbols takes LLR 0 for them, and a step with no received symbol at all is
not formed. The steps of a stream are numbered from 0 (the stream step
index). After the last step FLUSH_STEPS = L + U + BEST_LAT = 98 flush
steps follow, with y1 = y2 = 0, which is exactly enough to push the last
real position out of the reliability unit (section 4.2).

The code is not terminated. A stream starts with every path metric equal
and ends with the flush. Every real step yields exactly one LLR and a flush
step yields none, so a stream of N steps gives N LLRs, in order.

3.2 Slips
---------

A slip discards the next symbol of the buffer before the step it applies to
is formed. A slip requested by a write of 1 to SLIP applies to the next step
formed from received symbols after the write, and when no stream is in
progress to the first step of the next stream. A slip decided by the node
synchronizer at stream position p (section 3.8) applies to stream step
p + SLIP_LAG, with SLIP_LAG = 2 L = 128. It is dropped when the stream has
fewer steps. At most one symbol is discarded before a step, so a requested
and an automatic slip at the same step are one slip. A slip is applied when
ingest would form its step. A slip due when the stream has ended and one
symbol is left is dropped, and that symbol forms the last step, so the
stream always ends with a step that carries its last flag. A requested slip
written from the cycle in which a stream's last step is formed up to and
including the cycle in which its last flush step is issued, the cycle before
tready rises, is dropped and not counted. A slip written from the next cycle
on applies to the next step formed after the cycle of its write, which is
the first step of the next stream unless that step is formed in that same
cycle.

Every applied slip increments SLIPS and marks its step as the first of a
new epoch. The phase of a stream is the number of slips applied in it,
modulo the symbols per period, and reads in STATUS. It returns to 0 when the
next stream's first beat is accepted.

3.3 Branch metric
-----------------

The branch metric of a step for the hypothesis (c1, c2) is the cost

  bm(c1, c2) = 30 + (c1 ? y1 : -y1) + (c2 ? y2 : -y2),

in 0 .. 60, smaller being more likely. Every branch metric of a flush step is
30.

3.4 Add, compare and select
---------------------------

The 64 path metrics PM[s] are 10-bit values modulo 1,024 and are never
normalized. For state s and d = 0, 1 the candidate is
cand_d = PM[(s >> 1) + 32 d] + bm(c1(d, s), c2(d, s)) modulo 1,024, and
diff = cand_1 - cand_0 is read as a signed 10-bit value. The decision is
D[s] = 1 when diff < 0, else 0, so equal metrics keep the predecessor with
d = 0. The new metric is cand_D. The metric difference is

  M[s] = min(15, |diff| >> 1).

At the first step of a stream every old path metric is taken as 0. Reset
clears the path metrics.

The metrics of any two states differ by at most 6 x 60 = 360, so a
candidate comparison never meets a difference of 512 or more, and the
modulo comparison is exact.

The best state of a step is the state of least new metric, compared by the
sign of the 10-bit difference, with ties to the lower index.

3.5 Survivor memory and ML bits
-------------------------------

Each state s holds a register R1[s] of L bits, bit 0 the newest. At every
step R1[s] becomes ((R1[p] << 1) OR (s AND 1)) modulo 2^L, with p the
predecessor chosen by D[s]. After reset the registers read as zero, so the
ML bits of the global steps before step 0 are 0, and u_0 is the first bit
taken from a survivor path. The RTL gives out zeros for the first L + 1
issued steps with a counter that reset clears, instead of clearing the
64 x 64 register bits.

Steps are counted from reset over every issued step, real and flush (the
global step k). After step k, bit L - 1 of R1[best_k], with best_k the best
state of step k, is the ML bit u of global step k - L + 1. The ML bits form
one sequence across streams. The ML state of step j
is S_j = u_j + 2 u_(j-1) + ... + 32 u_(j-5) over that sequence.

3.6 Delay line and update
-------------------------

The delay line gives the update the decisions D_j and metric differences
M_j of step j together with the ML bits u_j .. u_(j-6).

Each state s holds a second register R2[s] of U bits, updated from the
delayed decisions exactly as R1. The reliability unit holds U reliabilities
rel[0 .. U-1] of 4 bits, where rel[i] belongs to the position j - 1 - i
when step j arrives. At step j the update does the following, in order.

1. p_ml = (S_j >> 1) + 32 u_(j-6) is the predecessor on the ML path and
   p_c = p_ml XOR 32 the competitor.
2. X = R2[p_ml] XOR R2[p_c], with R2 as it was before step j.
3. Every rel[i] with bit i of X set becomes min(rel[i], M_j[S_j]).
4. Position j - U (rel[U-1]) leaves. If it is a real step it yields its LLR.
5. The reliabilities shift by one place and rel[0] becomes 15.
6. R2 takes step j's decisions.

Flush steps update the reliabilities like real steps, because with equal
branch metrics their metric differences are those of the competing paths
that end the stream in other states. Their flag only suppresses output. A
stream of one step with both symbols erased therefore gives the LLR 0.

The two paths into S_j share the five newest bits, and bit 5 of X is always
set, so step j lowers positions j - 6 and older only. Position m leaves
when global step m + L + U + 2 is issued (section 4.2), so an LLR is pushed
out by a later step, real or flush, never by its own.

3.7 Output LLR
--------------

The LLR of position m has the magnitude

  mag = min(15, (rel * OUT_GAIN) >> 3),

where rel is the reliability with which the position left and OUT_GAIN is
the register of the position's stream (3 fraction bits). The LLR is +mag
when the ML bit u_m is 0 and -mag when it is 1.

3.8 Node synchronizer
---------------------

The node synchronizer re-encodes the ML bits with the plain code (C1 and C2
of u_j .. u_(j-6)) and compares them with the hard decisions of step j. It
skips symbols that were not transmitted and the zero fill of an incomplete
last step, and sees only real steps, in stream order, as positions.

At a stream's first position the lock state is cleared and the count is
held until position SYNC_GUARD = 5 (K - 1) = 30. The lock state then holds
until the next stream's first position. A position that starts an
epoch (a slip was applied at its step) abandons the window in progress and
holds the count until that position plus SYNC_GUARD. Positions below the
hold are not counted. Every other position belongs to a window of
LOCK_WINDOW positions, which counts the disagreements of its compared
symbols, 0 to 2 per position (every counted disagreement also increments
DISAGREEMENTS). At the last position p of a
window the following is decided.

- With more than LOCK_THRESHOLD disagreements the window is a loss. A loss
  while locked clears the lock and increments LOCK_LOSSES. When AUTO_SYNC is
  set, a slip is requested for stream step p + SLIP_LAG and the count is
  held from position p + 1 until the position that starts the new epoch.
- Otherwise the lock is set.

The next counted position starts a new window. The lock time per phase is
LOCK_WINDOW positions plus the delay from a loss to the slip's position
(SLIP_LAG) plus SYNC_GUARD. A 180 degree phase ambiguity needs no slip,
because both generators have odd weight, so an inverted symbol stream
decodes to the inverted bits.

4. Units
========

4.1 Data flow
-------------

The units are listed below in pipeline order.

=====================  ===========================================================
Unit                   Work
=====================  ===========================================================
rbl_sova_ingest        input stream, symbol buffer, depuncturing, un-inversion,
                       slips, flush, credit, branch metrics
rbl_sova_acs           32 butterflies, modulo metrics, decisions, metric
                       differences, first-step metrics, best-state tree
rbl_sova_survivor      register exchange of depth L, ML bits and ML history
rbl_sova_delay         delay line of decisions and metric differences in SRAM
                       macros, flags in a reset-cleared shift register
rbl_sova_update        register exchange of depth U, path comparison at the ML
                       state, reliability unit
rbl_sova_output        LLR forming, output FIFO, packing, credit return
rbl_sova_sync          re-encoding, windows, lock state, automatic slips
rbl_sova_ctrl          APB4 registers, settings banks, counters with snapshot
=====================  ===========================================================

4.2 Step alignment
------------------

Every stage advances only when a step arrives at it, one per cycle at most,
and nothing in the pipeline stalls. Each step carries flags down the
pipeline: real (a stream step), first (the first step of a stream), last
(the last real step of a stream) and bank (the settings bank of its
stream). The ACS gives the decisions of a step one cycle after ingest
issues it. The best-state tree takes BEST_LAT = 2 steps, so the survivor
gives the ML bit of step j with the decisions of step j + L + 1 (ML_DELAY).
The delay line returns step j with the decisions of step j + L + 2
(DELAY_STEPS), and the update holds the ML history one step to meet it. Both
the survivor and the delay line answer exactly two cycles after the
decisions of the step that pushed them.

The delay line holds 64 x (1 + 4) bits per step for 66 steps. Each row of
its ten single-port 64 x 64 SRAM macros holds two steps (640 bits), and the
ring has 33 rows. A row is read on the first step of a pair, its second step
kept in a holding register for the next step, and the pair just completed is
written from a holding register on the second step, so a read and a write
never share a cycle. The SRAM rows are not cleared by reset. The real flags
of the steps in the delay line travel in a flop shift register that reset
clears, so the line counts as flush steps until 66 steps have been written
after reset, and a stream after a reset in mid-stream gives exactly its own
LLRs.

4.3 Flow control and credit
---------------------------

The LLR of step j enters the output FIFO a fixed number of cycles after step
j + L + U + 2 is issued. Ingest keeps the real flags of the last
L + U + 2 = 98 issued steps in a shift register that reset clears. Issuing a
step, real or flush, needs and takes one credit when the step 98 steps
before it was real, because that is the LLR it pushes into the FIFO. The
credit count is 128 after reset, and every LLR popped from the FIFO returns
one. A step that needs a credit waits for it, flush steps included. The
FIFO holds the pipeline's cycle latency plus a beat plus room for the
sink's not-ready runs.

``o_s_axis_tready`` comes from a register. It is low in the following
cycles:

- while ``i_rst_n`` is low,
- while the symbol buffer cannot take two more symbols after the step
  issued in that cycle,
- from the cycle after a beat with tlast is accepted until the last flush
  step of that stream has been issued.

Every other unit has no ready. The output stream holds its beat until the
sink takes it, and the FIFO fills behind it until the credit stops ingest.

5. Budgets and timing
=====================

The targets of the block are given in the table below.

==================================================  ========================================
Figure                                              Target
==================================================  ========================================
Steps per cycle                                     1 at every rate. With the source valid
                                                    on every cycle and the sink ready on a
                                                    random 25% of cycles, a stream of N
                                                    steps and S slips spans at most
                                                    N + 2 + S cycles from its first beat to
                                                    its tlast beat, both counted (make test,
                                                    cases sova_random_r0, sova_throughput,
                                                    sova_random_r4 and sova_lock_loss)
Latency, last symbol of a step to its LLR on the    at most L + U + 32 = 128 cycles
port, input valid and sink ready every cycle
Last LLR after the beat with tlast, sink ready      at most L + U + 64 = 160 cycles
every cycle
Decoded bits equal to a full-traceback Viterbi      at least 99.9% of 10^6 bits at rate 1/2
decoder at its 10^-4 bit error rate                 and 7/8
==================================================  ========================================

The add-compare-select loop closes in one cycle. The best-state tree, the
selection of the two U-bit paths and the reliability update are pipelined
with their delays matched. There is no divide operator on signals and no
loop that searches a memory.

6. Chosen values
================

DIFF_W = 4 keeps a metric difference in a 4-bit field (64 x 5 bits per
step fill ten 64-bit macro columns at two steps per row). DIFF_SHIFT = 1 and
DIFF_W = 4 are the pick of the chain run of ``make sova-chain-gain`` (seed
8123, 16,384 RS(255,223) codewords at 2.29 dB on the same noise), which
counts the LCC failures given below. DIFF_SHIFT 0 and 1 give the same
failures, because path metric differences are always even, and DIFF_W 5
gives the failures of DIFF_W 4 at every shift. DIFF_SHIFT 1 costs no macro
column and no flop against the DIFF_SHIFT 2 set before the run, because the
field stays 4 bits, and it leaves a third as many LLRs at 0. A metric
difference below 2 gives reliability 0, and an LLR of 0 carries no ML bit.

Every OUT_GAIN of 8 or more gives the same failures, because LCC uses only
the order of the reliabilities and the values that saturate never rank
among the least reliable. The run picked OUT_GAIN 16, the value set before
it, among them. The reset value is 8 (1.0), because it keeps the LLRs on
the scale of the input LLRs: a path metric difference counts each differing
symbol's LLR twice, and DIFF_SHIFT 1 halves it.

============  =================  ==================  ==================
DIFF_SHIFT    OUT_GAIN 4 or 6    OUT_GAIN 8 to 32    LLRs of 0 at 8
============  =================  ==================  ==================
0             46                 46                  0.33%
1 (shipped)   219                46                  0.33%
2             3,072              219                 1.01%
3             16,284             3,072               2.48%
============  =================  ==================  ==================


The reset values LOCK_WINDOW 256 and LOCK_THRESHOLD 63 come from the lock
run of ``make sova-sync`` at rate 1/2 and its 10^-4 Eb/N0 of 3.45 dB (trial
seed 8101, locked-run seed 8123). There a right pairing never counts more
than 59 disagreements in a window of 256 (39,000 windows) and a wrong pairing
never fewer than 68 (3,900 windows). A punctured rate needs its own setting,
because the decoded bits of rate 7/8 err in bursts and a wrong phase
disagrees far less often than a wrong pairing of rate 1/2. At rate 7/8,
LOCK_WINDOW 1024 with LOCK_THRESHOLD 61 is the smallest window that
separates the two. The run's results are given in the table below. A trial
passes when lock is gained in the right pairing or phase within 8 lock times
per phase, and the locked run counts the losses of a right-phase lock.

=====================  ============  ====================  =====================
Rate, Eb/N0            LOCK_WINDOW,  Trials within the     Losses of lock in
                       THRESHOLD     bound                 locked positions
=====================  ============  ====================  =====================
1/2, 3.45 dB           256, 63       200 of 200            0 in 1,054,300
1/2, 3.45 dB           32, 19        200 of 200            0 in 1,031,900
7/8, 5.35 dB           1024, 61      800 of 800            0 in 1,131,100
7/8, 5.35 dB           256, 9        777 of 800            19 in 997,313
7/8, 5.35 dB           32, 4         682 of 800            23 in 994,248
=====================  ============  ====================  =====================

The survivor depth L = 64 and the update window U = 32 are compared with
L = U = 128 by ``make sova-depth`` (seed 7487, both settings on the same
noise, at least 100 errors a point). The Eb/N0 at which the LLR signs reach
a bit error rate of 10^-4 is given in the table below, with the 95%
interval of the loss over resamples of the streams. The interval is wide,
and an earlier run on other noise gave 0.42 dB (0.28 .. 0.55). At rate 7/8
the loss comes from L alone: a side run with L = 96 and U = 32, made at
DIFF_SHIFT 2, lost 0.02 dB.

=========  ================  ================  ==========================
Rate       L = 64, U = 32    L = U = 128       Loss (95% interval)
=========  ================  ================  ==========================
1/2        3.42 dB           3.42 dB           0.00 dB (0.00 .. 0.00)
7/8        5.83 dB           5.58 dB           0.25 dB (0.15 .. 0.59)
=========  ================  ================  ==========================
