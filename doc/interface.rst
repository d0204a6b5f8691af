==============================
Rabaul-LCC Interface
==============================

1. Ports
========

The top ``rbl_lcc_top`` and both build wrappers have the ports below. All
are synchronous to ``i_clk``.

=====================  ====  ==========  ===============================================
Port                   Dir   Width       Function
=====================  ====  ==========  ===============================================
i_clk                  in    1           clock, 80 MHz
i_rst_n                in    1           synchronous reset, active low
i_s_axis_tvalid        in    1           input beat valid
o_s_axis_tready        out   1           input beat ready
i_s_axis_tdata         in    40          eight signed 5-bit LLRs
i_s_axis_tuser         in    TAG_W       frame tag, sampled on the first beat
i_s_axis_tlast         in    1           last beat of the frame
o_m_axis_tvalid        out   1           output beat valid
i_m_axis_tready        in    1           output beat ready
o_m_axis_tdata         out   16          symbol or status
o_m_axis_tuser         out   TAG_W       frame tag, on every beat of the word
o_m_axis_tlast         out   1           status beat
i_psel                 in    1           APB4 select
i_penable              in    1           APB4 enable
i_pwrite               in    1           APB4 write
i_paddr                in    12          APB4 byte address
i_pwdata               in    32          APB4 write data
i_pstrb                in    4           APB4 byte strobes
i_pprot                in    3           APB4 protection, ignored
o_prdata               out   32          APB4 read data
o_pready               out   1           APB4 ready
o_pslverr              out   1           APB4 error
=====================  ====  ==========  ===============================================

A transfer on either stream takes place in a cycle in which valid and ready
are both high. The input stream never has to hold data stable on its own
account, and the output stream keeps tdata, tuser and tlast stable while
tvalid is high and tready is low.

Five outputs depend on inputs in the same cycle, through the combinational
paths listed below. They must be timed together with the logic that drives
the inputs and receives the outputs outside the block.

=================  ==========================  ===========================================
Output             Inputs                      Logic
=================  ==========================  ===========================================
o_pready           i_rst_n                     equal to i_rst_n
o_s_axis_tready    i_rst_n                     i_rst_n AND a register
o_m_axis_tvalid    i_rst_n                     i_rst_n AND a register
o_prdata           i_rst_n, i_psel, i_penable  registered read data, zero outside an
                                               access phase
o_pslverr          i_rst_n, i_psel, i_penable  registered error flag in an access phase,
                                               or an access phase without a setup phase
=================  ==========================  ===========================================

The i_rst_n term holds o_pready, o_s_axis_tready and o_m_axis_tvalid low in
every reset cycle (section 6). The APB address, direction, write data and
strobes are decoded in the setup phase and registered, so in the access phase
only i_rst_n, i_psel and i_penable act on the outputs. In both builds no other
input reaches an output in the same cycle.

The values of NSYM, ETA_MAX, WORD_PERIOD, ADMIT_PERIOD and the latency bound
for each build are given in the parameter table of "Rabaul-LCC Decoder
Specification", section 1, and TAG_W (default 8), FCR and FIELD_POLY in the
paragraph below that table. The rated throughput is one word every
WORD_PERIOD cycles. The block accepts frames offered at that rate and
delivers their words at the same rate, and the latency of every word is at
most the latency bound. Latency runs from the cycle in which the last beat of a frame is
accepted (beat N_s - 1, or an earlier beat with tlast) to the cycle in which
its status beat is transferred. Both hold while the sink is ready on the
share of cycles given in section 5 of the specification. After a sink stall
they return within the numbers of words given in its section 4.4.

2. Input stream
===============

One beat carries one symbol. Lane b of tdata (bits 5b+4 .. 5b) is the signed
two's-complement LLR of symbol bit b. A frame is N_s beats, from the first
transmitted symbol (p = 255 - N_s, e = N_s - 1) to the last (e = 0), with
tlast on the last. N_s is the value of the N_s register sampled with the
first beat, and the ETA register is sampled in the same cycle. The first beat
accepted after reset, and the first beat after a frame has ended, start a
frame.

A frame whose tlast comes at beat i < N_s - 1 is filled up by the block with
N_s - 1 - i symbols whose LLRs are all zero (hard value zero, reliability
zero, LRB 0), one per cycle from the cycle after its tlast, with tready low.
A frame with no tlast on beat N_s - 1 ends at that beat, and the following
beats up to and including the next beat with tlast are accepted and dropped.
Both cases set the length-error flag of the word, and the word is decoded and
output as usual.

Frames are paced by their completion cycle K. A frame that ends at beat
N_s - 1 is completed in the cycle in which that beat is accepted. A frame that
ends early, with tlast on beat i < N_s - 1, is completed in the cycle in which
that beat is accepted or in cycle K_prev + ADMIT_PERIOD, whichever is later,
where K_prev is the completion cycle of the previous frame. Beat N_s - 1 is
never accepted before cycle K_prev + ADMIT_PERIOD. A beat with tlast cannot be
refused for its tlast, so an early tlast is accepted and its fill symbols are
inserted at once, and only the completion waits. The first frame after reset
is not paced.

tready is driven by a register, gated only by i_rst_n. Its value in a cycle
never depends on tvalid, tdata, tuser or tlast in that cycle, and once high
it stays high until a beat is accepted or i_rst_n is low. It is low only in
the cycles given below.

=========================================================  ==================
Cycles with tready low                                     Cause
=========================================================  ==================
every cycle in which i_rst_n is low                        reset
the N_s - 1 - i cycles after a tlast on beat i < N_s - 1    fill symbols
with beat N_s - 1 next, every cycle before K_prev +         pacing
ADMIT_PERIOD
with a first beat next, from the end of the previous       word slots
frame until one cycle after the block can take a new word
=========================================================  ==================

Within a frame, tready is therefore high at beats 1 to N_s - 2, and after a
frame without tlast on beat N_s - 1 it is high for every dropped beat. The
block can take a new word when a word slot is free and the previous word has
left ingest. There are four slots. A word holds its slot from its first beat
until recovery has finished the word, 9 cycles after recovery has read its
last symbol, and the slot is free from the next cycle. The ingest stage
finishes a word 3 cycles after its last symbol (beat N_s - 1 or the last fill
symbol, in cycle L), or at its completion K if that is later, as section 5 of
the specification gives. The word leaves ingest 2 cycles after that, in the
cycle after the re-encoder has taken it, so no sooner than L + 5 and K + 2.
While the word ahead of it is still in the re-encoder, it leaves 2 cycles
after that word moves on to interpolation, an event that the ports do not
show. tready rises for the next first beat 1 cycle after the block can take a
new word, and not before D + 1, where D is the cycle of the accepted tlast
beat that ends a run of dropped beats (D = K when there is none). With the
block otherwise idle, this is cycle max(L + 6, K + 3, D + 1) exactly. When
all four slots are taken, tready rises no sooner than 2 cycles after recovery
has finished the oldest word, which is 11 cycles after recovery has read the
last symbol of that word.

Each LLR is expected at the scaling given in section 2.4 of the
specification.

3. Output stream
================

Each word leaves as N_s symbol beats in transmission order followed by one
status beat with tlast. Words leave in the order their first beats were
accepted. A symbol beat carries the output symbol in tdata[7:0], and
tdata[15:8] is zero. Every beat of a word carries the word's tag in tuser.

The status beat is laid out as shown below.

========  ===========  ===================================================
Bits      Field        Meaning
========  ===========  ===================================================
0         success      a vector was selected and every syndrome of c is zero
1         fallback     not success, and the symbols are the hard decisions
2         len_err      the frame had a length error
3         selected     some test vector qualified
7:4       vector       index v of the selected vector, zero when none
15:8      count        real positions where the output differs from the hard
                       decision, zero on fallback
========  ===========  ===================================================

The flip mask of vector v is v XOR (v >> 1).

4. Registers
============

The APB4 slave has no wait states. Out of reset, o_pready is high in every
cycle, and o_prdata and o_pslverr are valid in the access phase. A write
updates only the bytes whose strobe is set, and the range checks below apply
to the whole 32-bit value after the strobes are merged, so a write of 0x13 to
ETA is refused. Offsets are decoded in full, so an offset that is not one of
the table below (0x001, for example) is unmapped. i_pprot is ignored. Every
access phase must follow a setup phase sampled with i_rst_n high. An access
phase without one changes nothing, reads zero and completes with o_pslverr
high. The register map is given below.

=======  ==============  ====  ==============  ================================================
Offset   Name            Type  Reset           Fields
=======  ==============  ====  ==============  ================================================
0x000    ETA             RW    ETA_MAX         [3:0] flipped positions, 0 .. ETA_MAX
0x004    NS              RW    255             [7:0] shortened length N_s, NSYM+1 .. 255
0x008    SNAPSHOT        WO    0               [0] write 1 to copy all counters to the shadows
0x00C    STATUS          RO    1               [0] idle, [7:4] words in flight
0x010    BUILD_CODE      RO    build           [7:0] NSYM, [11:8] ETA_MAX, [23:16] FCR
0x014    BUILD_FIELD     RO    build           [8:0] FIELD_POLY
0x020    FRAMES_IN       RO    0               frames whose completing beat was accepted
0x024    FRAMES_OUT      RO    0               status beats transferred
0x028    SUCCESSES       RO    0               status beats with success
0x02C    FALLBACKS       RO    0               status beats with fallback
0x030    CORRECTED       RO    0               sum of the count field of status beats
0x034    LEN_ERRORS      RO    0               status beats with len_err
0x040    SHADOW_0 .. 5   RO    0               snapshot of 0x020 .. 0x034, same order
=======  ==============  ====  ==============  ================================================

Unused bits read as zero. A read of SNAPSHOT returns zero. FRAMES_IN counts a
frame in the cycle in which its last beat (beat N_s - 1, or a beat with tlast)
is accepted, also where the completion of that frame is still pending.
Counters are 32 bits wide and wrap. They are cleared only by reset. Words in
flight counts words whose first beat was accepted and whose status beat was
not yet transferred, and idle is set when it is zero.

An access completes with o_pslverr high and changes nothing in these cases:

* a write of ETA above ETA_MAX,
* a write of NS outside NSYM+1 .. 255,
* a write to a read-only register,
* a read or write of an unmapped offset (read data zero).

5. Meetings on one resource
===========================

Where two requests meet in one cycle the outcome is fixed as listed below.

==================================================  =============================================
Meeting in one cycle                                Outcome
==================================================  =============================================
ETA or NS write and the first beat of a frame       the frame uses the value before the write
SNAPSHOT write and a counter increment              the shadow gets the value before the
                                                    increment, and the increment appears in
                                                    the live counter and the next snapshot
Counter read and its increment                      the read returns the value before the
                                                    increment
Completing input beat and a status beat             both counters increment
==================================================  =============================================

6. Reset
========

The block has one reset, which clears every word in flight, the counters and
the registers. In every cycle in which i_rst_n is low, o_s_axis_tready,
o_m_axis_tvalid and o_pready are low, so no port accepts or offers a
transfer. In the cycle in which i_rst_n rises, tready and o_pready are high,
and a beat offered in that cycle is accepted and starts a frame. tready then
follows section 2 (after a first beat with tlast it is low for the fill
symbols from the next cycle). An APB access whose setup phase is sampled with
i_rst_n high completes normally, and the earliest such setup phase is in the
cycle in which i_rst_n rises. A reset in the middle of a frame loses the
frame, its pending completion and the beats already accepted.
