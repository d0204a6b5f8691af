=====================================
Rabaul-LCC Decoder Specification
=====================================

1. Design
=========

Rabaul-LCC is a soft-decision Reed-Solomon decoder for primitive length-255
codes over GF(2^8). It decodes with the low-complexity Chase (LCC) algorithm,
using re-encoding and coordinate transformation, unified backward-forward
interpolation over Gray-ordered test vectors, polynomial selection by root
counting and full-Chien-search codeword recovery. The recovery follows
"Efficient Codeword Recovery Architecture for Low-complexity Chase
Reed-Solomon Decoding", Sections III and IV. The interpolation follows
"Interpolation-based Chase BCH Decoder", Section III.B, without its systematic
re-encoding and its binary selection shortcut.

One RTL top, ``rbl_lcc_top``, carries every build parameter. Two builds ship
as thin wrappers. Their parameters are given in the table below.

========================  ===============  ===============
Parameter                 rbl_lcc_255_239  rbl_lcc_255_223
========================  ===============  ===============
NSYM (n-k)                16               32
t                         8                16
ETA_MAX                   3                4
Test vectors              up to 8          up to 16
WORD_PERIOD (cycles)      384              1,024
ADMIT_PERIOD (cycles)     360              960
Latency bound (cycles)    1,536            4,096
========================  ===============  ===============

The remaining parameters are FIELD_POLY (default 0x11D, must be primitive),
FCR (first consecutive root exponent, default 0) and TAG_W (default 8). The
block runs on one clock (``i_clk``, 80 MHz) with one synchronous active-low
reset (``i_rst_n``).

2. Code conventions
===================

2.1 Field and code
------------------

The primitive element alpha is the residue x modulo FIELD_POLY. A field
element is a byte whose bit b is the coefficient of alpha^b. An
elaboration-time assertion fails when FIELD_POLY is not primitive.

The generator polynomial has the roots alpha^(FCR+m) for m = 0 .. NSYM-1.
Encoding is systematic and the first transmitted symbol is the coefficient of
x^254. These are the conventions of reedsolo with prim = FIELD_POLY,
generator = 2, fcr = FCR and nsym = NSYM.

2.2 Positions
-------------

A word has 255 positions. The transmission index p runs from 0 to 254 and the
locator exponent is e = 254 - p, so the symbol at p is the coefficient of x^e
and its evaluation point is alpha^e. For a shortened length N_s the positions
p < 255 - N_s (e >= N_s) are pads. Pads are zero and are never transmitted.
The real positions are e = 0 .. N_s-1, and the first received symbol has
e = N_s - 1. Word buffers are addressed by e. Every Chien search runs in
ascending e, so its first step evaluates at alpha^0 = 1, the last transmitted
symbol.

2.3 Column multiplier
---------------------

Both documents cited in section 1 use the evaluation-map code
c'_e = f(alpha^e). A codeword c of the generator-polynomial code maps to it by
c'_e = s_e c_e with s_e = alpha^(e(FCR-1)). The decoder applies s_e where it
forms interpolation points and removes it in recovery. For FCR = 1 the
multiplier is one.

2.4 Soft input
--------------

Each input beat carries eight signed 5-bit LLRs. Lane b (tdata[5b+4:5b])
belongs to symbol bit b. A positive LLR favours 0, so the hard bit is 1 when
the LLR is negative. The magnitude of an LLR is its absolute value saturated
at 15, so -16 counts as 15. The reliability of a symbol is the smallest
magnitude over its eight lanes, and its least reliable bit (LRB) is the lowest
lane index with that magnitude. The flipped symbol is the hard symbol with its
LRB inverted, and delta_e = 2^LRB is the field element that does it.

The LLRs are expected at 2.5 steps per natural LLR unit, rounded to the
nearest step and saturated to -16 .. 15. One step is then 0.4 natural units,
and the 5-bit range covers natural magnitudes up to about 6. For BPSK over
AWGN, with bit 0 sent as +1 at amplitude A, the natural LLR of a received
sample y is 2Ay/sigma^2. The demodulator therefore multiplies y by
5A/sigma^2, with A and sigma^2 taken from its own amplitude and noise
estimates, and then rounds and saturates. Other scalings are decoded by the
same rules at a higher frame error rate.

The step is fine and the range narrow because the reliability is the
smallest of eight magnitudes. The symbols that form R-bar and the flip
candidates lie far below saturation, and a finer step orders them better
than a wider range would. Of the scalings from 0.25 to 4 steps per unit, 2.5
gave the fewest fixed-point frame failures at the 1% floating-point SNR
summed over both builds (``make scale``), and the failures rise again at 3
and 4.

3. Algorithm
============

3.1 Ordering and the unreliable set
-----------------------------------

The sort key of a real position is the pair (reliability, p), compared
lexicographically. On equal reliability the earlier received symbol therefore
counts as less reliable. The NSYM real positions with the smallest keys form
the unreliable set R-bar, ranked 0 (smallest key) to NSYM-1. All other
positions, pads included, form R. Pads are never offered to the sorter, so
they never enter R-bar. N_s must lie in NSYM+1 .. 255. The ranks 0 .. ETA_MAX-1
are the flip candidates, and candidate b is toggled by bit b of a flip mask.

3.2 Re-encoding
---------------

Re-encoding is erasure decoding of the hard-decision word r with R-bar as the
erasures. The syndromes are S_m = r(alpha^(FCR+m)) for m = 0 .. NSYM-1. The
erasure locator is Lambda(x) = product over R-bar of (1 + alpha^e x), and w(x)
= product over R-bar of (x + alpha^e) is Lambda with its coefficients
reversed. The evaluator is Omega(x) = S(x) Lambda(x) mod x^NSYM.

For every e in R-bar the re-encoder computes:

* the hard interpolation point (alpha^e, beta_e) with
  beta_e = alpha^(e(NSYM-1)) Omega(alpha^-e),
* w_odd(alpha^e), where a_odd is the sum of the odd-degree terms of a,
* the erasure value ehat_e = beta_e / (s_e w_odd(alpha^e)).

For each flip candidate it also computes the flipped point
beta'_e = beta_e + delta_e s_e w_odd(alpha^e). The codeword phi agrees with r on
R and is r_e + ehat_e on R-bar.

3.3 Test vectors
----------------

The register ETA (0 .. ETA_MAX) sets the number of flipped positions and so
the 2^ETA test vectors. Vector v, for v = 0 .. 2^ETA-1, uses the flip mask
g(v) = v XOR (v >> 1), where a set bit b means candidate b takes its flipped
point. Vector v differs from vector v-1 only in bit b = ctz(v), the number of
trailing zeros of v.

3.4 Interpolation
-----------------

Two bivariate polynomials Q^(l)(x, y) = q1^(l)(x) y + q0^(l)(x), l = 0, 1,
are kept with signed weights w_0 and w_1. They start as Q^(0) = 1 with
w_0 = 0 and Q^(1) = y with w_1 = -1. In every choice below a tie between the
weights goes to Q^(0).

Forward step, adding the point (a, beta):

1. E_l = Q^(l)(a, beta) for l = 0, 1.
2. f is the index of lower weight among those with E_l nonzero, and g = 1 - f.
3. Q^(g) becomes E_f Q^(g) + E_g Q^(f).
4. Q^(f) becomes (x + a) Q^(f), and w_f increases by one.

Backward step, deleting a point at x = a:

1. B_l = q1^(l)(a) for l = 0, 1.
2. b is the index of lower weight among those with B_l nonzero, and o = 1 - b.
3. Q^(o) becomes (B_b Q^(o) + B_o Q^(b)) / (x + a), which divides exactly,
   and w_o decreases by one. Q^(b) is kept.

The two evaluations are never both zero while the points of the current
vector have distinct x (the model asserts this).

Vector 0 adds the NSYM hard points one forward step each, in descending key
order (rank NSYM-1 first, rank 0 last). Each further vector v takes one
unified iteration on the toggled candidate b = ctz(v), whose x-coordinate is a.
The iteration deletes the candidate's current point (its hard point when bit b
of g(v-1) is clear, otherwise its flipped point) and adds the other one,
called (a, beta_new). It is the backward step followed by the forward step,
but the forward evaluations are computed from the polynomials before the
backward step (look-ahead):

* E_b = Q^(b)(a, beta_new),
* E_o = ( B_b D^(o) + B_o D^(b) ) with
  D^(l) = q1^(l)'(a) beta_new + q0^(l)'(a).

Here ' is the formal derivative. Because x a'(x) = a_odd(x), a'(a) equals
a_odd(a) / a, and it is formed by running the odd coefficients through Horner
in a^2 without the final multiplication by a. Taking a_odd(a) itself instead
would scale E_o by a, and every flipped vector would be wrong.

After every step both polynomials vanish at every point of the current vector,
and the weights sum to NSYM-1 after each complete vector. The output of a
vector is the polynomial of lower weight (tie to Q^(0)), written
q1(x) y + q0(x). It has deg q0 <= t-1 and deg q1 <= t. The other polynomial
can reach weight NSYM, the normal case for an error-free word, so the
interpolator holds q0 up to degree NSYM and q1 up to degree NSYM+1.

Every vector v = 0 .. 2^ETA-1 is interpolated and passed to selection, also
after a vector has qualified.

3.5 Selection
-------------

Vector v qualifies when its q1 is nonzero and the number of distinct roots of
q1 among the real positions (alpha^e with e < N_s) equals deg q1. A constant
nonzero q1 qualifies with no roots. A root at a pad position therefore
disqualifies the vector. The first qualifying vector in the order
v = 0, 1, .. is selected. When none qualifies, the word is not selected.

3.6 Codeword recovery
---------------------

For e = 0 .. N_s-1 recovery evaluates q1, q0 and w and their odd parts at
alpha^e. Membership of R-bar is w(alpha^e) = 0. The transformed symbol fbar_e
follows the four cases of equation (4) of "Efficient Codeword Recovery
Architecture for Low-complexity Chase Reed-Solomon Decoding", Section III:

====  ==============  ================  =========================================
Case  Position        q1(alpha^e)       fbar_e
====  ==============  ================  =========================================
A     R               zero              q0 / (q1_odd w)
B     R               nonzero           0
C     R-bar           nonzero           q0 / (q1 w_odd)
D     R-bar           zero              q0_odd / (q1_odd w_odd)
====  ==============  ================  =========================================

All values are taken at alpha^e. The decoded symbol is
c_e = fbar_e / s_e + phi_e. The division by s_e is folded into the q0 search,
whose coefficient j is stepped by alpha^(j+1-FCR) instead of alpha^j, because
q0 or its odd part is the numerator of every nonzero case. In case B no
division is made and zeros are passed into the later multipliers. A zero
denominator (which a selected vector never produces) gives fbar_e = 0.

3.7 Output check
----------------

The output check computes NSYM syndrome multiples of c in the ascending order
in which recovery produces it, with Horner constants alpha^-(FCR+m). A word
succeeds when a vector was selected and every syndrome is zero. A successful
word is output as c. Every other word is output as the hard decisions r with
the fallback flag set. The corrected-symbol count is the number of real
positions where the output differs from r, so it is zero on fallback.

A selected vector does not guarantee a codeword, because selection compares
the root count of q1 with its degree and not with the weight of the output
polynomial. This happens, for example, when the syndromes S_0 .. S_(t+d-1)
of a test vector are those of d errors (d < t) and the later ones are not.
The vector's q1 then has degree d and its roots at those errors, q0 has a
degree of up to t-1, and the vector is selected. Recovery changes the test
vector only at the d roots, and the check falls back. The status beat of
such a word keeps the selected flag and the index of the selected vector.

4. Units
========

4.1 Data flow
-------------

The pipeline has five word stages, each holding one word. Stage 3 is the
interpolator and selection together, and stages 4 and 5 share the output
check. The units are listed below in pipeline order.

==============  =====  ==========================================================
Unit            Stage  Work
==============  =====  ==========================================================
rbl_ingest      1      AXI4-Stream slave, hard decision, reliability, LRB,
                       syndromes, length check, pacing, sorter (rbl_sorter),
                       writes r_e into the word buffer
rbl_reencoder   2      Lambda, Omega, w, points, flipped points, ehat_e written
                       into the word buffer
rbl_interp      3      unified backward-forward interpolation, two coefficients
                       per cycle
rbl_select      3      L-lane Chien root counting of q1, first qualifying vector
rbl_recover     4      three Chien searches, case multiplexers, composite-field
                       inverter (rbl_gf_inv), addition of phi
rbl_outcheck    4, 5   syndromes of c, verdict, count, output buffer, streamer
rbl_ctrl        all    slot scheduler (rbl_slot_sched), register file
                       (rbl_apb_regs), slot contexts, counters
rbl_word_buf    1-4    four word-slot RAMs with their port multiplexers
==============  =====  ==========================================================

4.2 Stage hand-off
------------------

Stages 2, 3 and 4 share one hand-off protocol with rbl_slot_sched. A one-cycle
``i_start`` pulse starts a unit, and the unit copies what it needs from the
result ports of the previous stage in that cycle. The interpolator is the
exception. It copies ETA at ``i_start`` and the points, beta' and w in the
next cycle, so that ``i_start`` drives only a few registers. The unit answers
with a one-cycle ``o_done`` pulse. Its result ports are stable from
``o_done`` up to and including the cycle of its next ``i_start``. A start
never arrives while the unit is busy, nor in the cycle of the unit's own
``o_done``. Interpolation, selection and recovery are already idle in that
cycle. The re-encoder is not, because it raises ``o_done`` in the last cycle
of its drain state, and it can take a start only from the next cycle. Every
unit asserts that a start finds it idle.

Each stage is IDLE, BUSY or HELD (done, result not yet copied), and the
scheduler keeps these states in registers. It starts stage k+1 when stage k is
HELD and stage k+1 is IDLE, and stage 4 also needs a free output slot. Stage k
moves from HELD to IDLE at the end of the cycle in which stage k+1 starts.
Stage 4 has no successor and moves from BUSY to IDLE at its ``o_done``. A unit
is therefore started again no sooner than one cycle after its ``o_done`` in
stage 4 and two cycles after it in stages 2 and 3. The re-encoder can be
started again in the cycle after the interpolator's start at the earliest,
which is the cycle in which the interpolator copies the re-encoder's results.
Stage 1 is started by the first beat of a frame, which ingest accepts only
in the cycle in which i_rst_n rises or when a word slot was free and stage 1
was IDLE in the previous cycle (4.4).
Words therefore move strictly in arrival order.

The results handed from stage to stage are listed below.

==========  ===============================================================
Hand-off    Content
==========  ===============================================================
1 to 2      syndromes S_0 .. S_NSYM-1, R-bar as (e, LRB) in rank order
2 to 3      points (alpha^e, beta_e) in rank order, beta' of ranks
            0 .. ETA_MAX-1, coefficients w_0 .. w_NSYM
3 to 4      q0 and q1 of the selected vector (t+1 coefficients each, zero
            when none is selected), the selected flag and vector index, and
            w passed through
4 to 5      {c_e, r_e} in the output buffer and the word's status
==========  ===============================================================

The interpolator hands each vector to selection through a valid-ready port
with a one-vector queue in rbl_select. Recovery hands c_e and r_e to the
output check as a stream in ascending e, one symbol per cycle at most.

4.3 Word slots and buffers
--------------------------

There are four word slots, used round robin. A slot is taken when ingest
accepts the first beat of a frame. It is released by the ``o_done`` of
recovery, which comes 9 cycles after recovery has read the last symbol of the
slot, and is free from the next cycle. Each slot has one 256 x 16 single-port
RAM (rbl_ram_sp, one RM_IHPSG13_1P_256x16 macro). The low byte holds r_e and
the high byte ehat_e, written with the bit mask. Only the stage that owns a
slot addresses its RAM, so no port is ever shared. Recovery reads ehat_e only
where w(alpha^e) = 0, so stale high bytes at R positions are harmless. The
output buffer has two slots of the same RAM holding {c_e, r_e}, written by
recovery and read by the streamer in transmission order. SRAM read data is
registered before it enters any general multiplier.

Each word slot has a context written when the first beat is accepted. It holds
the tag and the ETA and N_s values sampled in that cycle, and the length-error
flag written when ingest completes the word. Register writes therefore never
affect a word in flight.

4.4 Flow control and pacing
---------------------------

Ingest paces words by their completion cycle. A frame that ends at beat
N_s-1 completes in the cycle in which that beat is accepted, and ingest holds
beat N_s-1 with tready low until ADMIT_PERIOD cycles after the previous
completion. Every later stage fits within ADMIT_PERIOD, so words do not queue
behind each other and the latency is the sum of the stage times. Because
ADMIT_PERIOD is shorter than the word period, the block catches up after a
sink stall while the source offers words at the rated rate. A sink stall of S
cycles puts the input at most S cycles behind its schedule, and every word
admitted after it gains WORD_PERIOD - ADMIT_PERIOD cycles on the source (24
in RS(255,239) and 64 in RS(255,223)). The input is therefore back on its
schedule within ceil(S / (WORD_PERIOD - ADMIT_PERIOD)) words, which is 63
words both for a 1,500-cycle stall in RS(255,239) and for a 4,000-cycle
stall in RS(255,223). Because at most five words are in flight (stages 1 to 3
hold one word slot each, and recovery starts only into a free output slot, so
stage 4 and the two output slots hold at most two), the latency of every word
is back within its bound by the eighth word after the stall ends.

tready is a register, set one cycle ahead from the state that the next beat
will meet (the frame state, the next position, the admit counter one cycle on
and the allow flag of the scheduler). It never depends on the beat on the
port, so ingest cannot refuse a beat for its tlast. A frame whose early tlast
is accepted before the admit window opens is filled at once, its completion
stays pending until the window opens, and the ``o_done`` hand-off of its word
waits for that completion. Such a completion falls exactly ADMIT_PERIOD
cycles after the previous one. The next frame cannot start before it, so at
most one completion is pending. The wait adds up to ADMIT_PERIOD - 1 cycles
to the latency of that word, which is counted from its tlast, and the
latency is then the wait plus the stage times. With the budgets of section 5
and N_s = 255, it is at most 359 + 200 + 340 + 271 + 341 = 1,511 cycles in
RS(255,239) with the sink ready on 75% of cycles, and
959 + 500 + 960 + 271 + 640 = 3,330 cycles in RS(255,223) at 40%, within the
latency bounds of 1,536 and 4,096. Holding the tlast beat at the port instead
would not shorten this wait.

The allow flag falls only when ingest starts a word, so an allow seen in one
cycle still holds in the next, and tready at a first beat follows allow one
cycle late. This costs one cycle between frames. The ingest stage itself and
every hand-off keep their timing. The tready register is reset to 1,
because reset leaves every slot free and stage 1 IDLE.

The streamer reads ahead into a two-entry skid buffer and sends one beat in
every cycle in which the sink is ready. Backpressure reaches the input as a
low tready and never loses a word.

5. Budgets and timing
=====================

Each stage finishes a word within the budgets below, counted in cycles from
the cycle in which it starts.

===================================  ===================  ===================
Stage                                RS(255,239)          RS(255,223)
===================================  ===================  ===================
Ingest                               N_s symbols + 4      N_s symbols + 4
Re-encoder                           200                  500
Interpolation and selection          340                  960
Recovery and output check            N_s + 16             N_s + 16
Output streaming                     N_s + 1 beats        N_s + 1 beats
ADMIT_PERIOD                         360                  960
===================================  ===================  ===================

Ingest finishes (its ``o_done`` pulse) 3 cycles after the last symbol of the
word, or in the completion cycle of a frame whose early tlast came before its
admit window opened, if that is later. The stage is free for the next word 2
cycles after that, in the cycle after the re-encoder has taken the word
(4.2).

The re-encoder takes a fixed 2 NSYM + 1 + NSYM ceil(NSYM/4) + r + 7 cycles,
where r is the number of Horner lanes used in its last round (108 cycles for
NSYM = 16 and 332 for NSYM = 32).

Interpolation takes NSYM forward steps and 2^ETA - 1 unified iterations.
Two coefficients of each polynomial are processed per cycle, and an iteration
takes ceil((d_x + 1) / 2) + P cycles with P = 5, where d_x = max(w_0, w_1) + 1
bounds the x-degree of the four coefficient polynomials that the iteration
reads. The evaluations for the next iteration are formed while the updated
coefficients are written, so iterations follow each other without a gap. The
first forward step starts in the cycle after ``i_start``, the cycle in which
the interpolator copies its inputs (4.2), and takes its point from the input
ports. A vector is offered to selection one cycle after its last iteration
ends, so vector 0 is offered F + 2 cycles after the start, where F is the sum
of the forward step lengths.

A weight grows by at most one per forward step, so forward step s
(s = 0 .. NSYM-1) takes at most ceil((s + 2) / 2) + 5 cycles. F is therefore
at most (NSYM/2)(NSYM/2 + 2) + 5 NSYM cycles, 160 for NSYM = 16 and 448 for
NSYM = 32, and an error-free word, where one polynomial grows to w(x),
reaches it. A unified iteration takes at most NSYM/2 + 6 cycles (14 and 22).

Selection has L = ceil(255 / (NSYM/2 + 7)) lanes (17 and 12), so the root
count of one vector takes C = ceil(255 / L) cycles (15 and 22). The counter
takes a vector from the queue one cycle after its hand-over, or in the last
cycle of the count before it if that is later, and selection finishes C + 3
cycles after the counter has taken the last vector. Because C is at least
the longest unified iteration, every later vector reaches the queue before
the count ahead of it ends, and the counter runs without a gap from vector 0
on. Stage 3 therefore finishes at most
(F + 2) + 1 + 2^ETA_MAX C + 3 = F + 6 + 2^ETA_MAX C cycles after its start,
which is 160 + 6 + 8 x 15 = 286 cycles for RS(255,239) and
448 + 6 + 16 x 22 = 806 for RS(255,223), against budgets of 340 and 960. A
unified iteration with balanced weights takes only
ceil((NSYM/2 + 2) / 2) + 5 cycles (10 and 14), which is less than one count,
so the interpolator then waits on the one-vector queue.

The rated throughput and latency hold while the sink is ready on a random 75%
of cycles (RS(255,239)) or 40% (RS(255,223)). A word needs N_s + 1 output
beats, so below 67% and 25% no design keeps the rate.

A path holds at most two general GF(2^8) multipliers in series. There is no
divide operator on signals and no loop that searches a RAM. The composite-field
inverter is pipelined, and its basis-change matrices are computed from
FIELD_POLY by constant functions at elaboration.
