========================================
Rabaul-LCC Telecommand BCH Decoder Interface
========================================

1. Ports
========

The top ``rbl_bch_top`` has the ports below. All are synchronous to
``i_clk``.

=====================  ====  ==========  ===============================================
Port                   Dir   Width       Function
=====================  ====  ==========  ===============================================
i_clk                  in    1           clock, 80 MHz
i_rst_n                in    1           synchronous reset, active low
i_s_axis_tvalid        in    1           input beat valid
o_s_axis_tready        out   1           input beat ready
i_s_axis_tdata         in    40          eight signed 5-bit LLRs, one octet
i_s_axis_tuser         in    TAG_W       codeblock tag, sampled on the first beat
i_s_axis_tlast         in    1           last beat of the codeblock
o_m_axis_tvalid        out   1           output beat valid
i_m_axis_tready        in    1           output beat ready
o_m_axis_tdata         out   32          information octet or status
o_m_axis_tuser         out   TAG_W       codeblock tag, on every beat of the codeblock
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
are both high. The output stream keeps tdata, tuser and tlast stable while
tvalid is high and tready is low. The outputs that depend on inputs in the
same cycle are those of the Reed-Solomon block ("Rabaul-LCC Interface",
section 1): o_pready equals i_rst_n, o_s_axis_tready and o_m_axis_tvalid are
i_rst_n AND a register, and o_prdata and o_pslverr depend on i_rst_n, i_psel
and i_penable. No other input reaches an output in the same cycle.

The rated throughput is one codeblock every 256 cycles. The block accepts
codeblocks offered at that rate and delivers them at the same rate, and the
latency of every codeblock is at most 1,024 cycles, from the cycle in which
its last beat is accepted to the cycle in which its status beat is
transferred. Both hold while the sink is ready on a random 25% of cycles.

2. Input stream
===============

One beat carries one octet. Lane b of tdata (bits 5b+4 .. 5b) is the signed
two's-complement LLR of octet bit b, and bit 7 is transmitted first, so beat
j lane b is codeblock bit p = 8j + 7 - b. A codeblock is 8 beats with tlast
on beat 7. The ETA, CHANGE_LIMIT, SOFT_LIMIT and TAIL_LIMIT registers are
sampled in the cycle in which the first beat is accepted. The first beat accepted after
reset, and the first beat after a codeblock has ended, start a codeblock.

A codeblock whose tlast comes at beat i < 7 is filled by the block with
7 - i beats whose LLRs are all zero, one per cycle from the cycle after its
tlast, with tready low. A fill beat is decoded as if it had been received, so
its parity bits become 1 after un-complementing. A codeblock with no tlast on
beat 7 ends at that beat, and the following beats up to and including the
next beat with tlast are accepted and dropped. Both cases set the
length-error flag, and the codeblock is decoded and output as usual.

Codeblocks are paced by their completion cycle K. A codeblock that ends at
beat 7 is completed in the cycle in which that beat is accepted. A codeblock
with tlast on beat i < 7 is completed in the cycle in which that beat is
accepted or in cycle K_prev + 240, whichever is later, where K_prev is the
completion cycle of the previous codeblock. Beat 7 is never accepted before
cycle K_prev + 240. The first codeblock after reset is not paced.

tready is driven by a register, gated only by i_rst_n. Its value in a cycle
never depends on tvalid, tdata, tuser or tlast in that cycle, and once high
it stays high until a beat is accepted or i_rst_n is low. It is low only in
the cycles given below.

=========================================================  ==================
Cycles with tready low                                     Cause
=========================================================  ==================
every cycle in which i_rst_n is low                        reset
the 7 - i cycles after a tlast on beat i < 7               fill beats
with beat 7 next, every cycle before K_prev + 240          pacing
with a first beat next, from the end of the previous       ingest hand-off
codeblock until one cycle after the block can take a new
one
=========================================================  ==================

Within a codeblock, tready is therefore high at beats 1 to 6, and after a
codeblock without tlast on beat 7 it is high for every dropped beat. Let L be
the cycle of the last row of a codeblock: the cycle in which beat 7 is
accepted, or cycle T + 7 - i for a tlast on beat i < 7 accepted in cycle T,
when the last fill beat is inserted. Ingest finishes the codeblock in cycle
L + 3, or in its completion cycle K if that is later. The re-encoder takes the
codeblock in the next cycle, and the block can take a new codeblock 1 cycle
after that. While the codeblock ahead is still in the re-encoder, the
re-encoder takes it 1 cycle after that codeblock moves on to interpolation,
an event that the ports do not show. tready rises for the next first beat 2
cycles after the re-encoder has taken the codeblock, and not before D + 1,
where D is the cycle of the accepted tlast beat that ends a run of dropped
beats (D = K when there is none). With the block otherwise idle, this is
cycle max(L + 6, K + 3, D + 1) exactly. The four stages hold one codeblock
slot each, so a slot is always free when ingest is idle, and the slots never
hold tready low on their own.

3. Output stream
================

Each codeblock leaves as 7 information beats in transmission order followed
by one status beat with tlast. Codeblocks leave in the order their first
beats were accepted. Information beat j carries octet j of the output word
in tdata[7:0], bit b being codeblock bit p = 8j + 7 - b, and tdata[31:8] is
zero. The output word is the decoded word c on success and the hard
decisions r on a fallback or a tail. Every beat of a codeblock carries its
tag in tuser.

The status beat is laid out as shown below.

========  ==============  ===================================================
Bits      Field           Meaning
========  ==============  ===================================================
0         success         selected, zero remainder, within both limits,
                          not a tail
1         fallback        neither success nor tail, the octets are the hard
                          decisions
3:2       reason          on fallback the first that applies: 0 no vector
                          selected, 1 remainder nonzero, 2 change count
                          above CHANGE_LIMIT, 3 soft distance above
                          SOFT_LIMIT; 0 on success and on a tail
4         len_err         the codeblock had a length error
5         selected        some test vector qualified
9:6       vector          index v of the selected vector, zero when none
15:10     change_count    positions e = 0 .. 62 where c differs from r,
                          zero when none is selected
25:16     soft_distance   sum of the reliabilities of those positions, zero
                          when none is selected
26        filler          hard decision of the filler bit
27        tail            the codeblock is the CLTU tail sequence, the
                          octets are the hard decisions
31:28     zero
========  ==============  ===================================================

Exactly one of success, fallback and tail is set on every status beat. The
flip mask of vector v is v XOR (v >> 1). The vector is the qualifying vector
whose candidate codeword has the least soft distance, a tie going to the
lower v. The change count and soft distance describe that candidate also on
a fallback or a tail with a selected vector, so a limit fallback shows the
values that exceeded the limit. The soft distance does not count the filler.

The tail flag is set when a vector was selected and the tail distance T is
smaller than the soft distance plus the filler's reliability when the filler
is 1, or when no vector was selected and T is at most TAIL_LIMIT. T is the
sum of the reliabilities of the code bits whose hard decision (parity
un-complemented) differs from the tail sequence C5C5C5C5C5C5C579 with its
parity un-complemented the same way, plus the filler's reliability when the
filler is 0. The tail test comes before the success and fallback rules
("Rabaul-LCC Telecommand BCH Decoder Specification", section 3.8).

4. Registers
============

The APB4 slave follows the rules of the Reed-Solomon block ("Rabaul-LCC
Interface", section 4): no wait states, o_pready high in every cycle out of
reset, writes merged by byte strobes before the range checks, offsets
decoded in full, i_pprot ignored, and an access phase without a setup phase
reading zero with o_pslverr high. The register map is given below.

=======  ==============  ====  ==============  ================================================
Offset   Name            Type  Reset           Fields
=======  ==============  ====  ==============  ================================================
0x000    ETA             RW    4               [2:0] flipped positions, 0 .. 4
0x004    CHANGE_LIMIT    RW    5               [2:0] largest accepted change count, 0 .. 5
0x008    SOFT_LIMIT      RW    13              [9:0] largest accepted soft distance
0x00C    SNAPSHOT        WO    0               [0] write 1 to copy all counters to the shadows
0x010    STATUS          RO    1               [0] idle, [7:4] codeblocks in flight
0x014    BUILD_CODE      RO    build           [7:0] 63, [15:8] 56, [19:16] ETA_MAX,
                                               [30:24] BCH_FIELD_POLY
0x018    TAIL_LIMIT      RW    75              [9:0] largest tail distance taken as a tail
                                               when no vector was selected
0x020    BLOCKS_IN       RO    0               codeblocks whose completing beat was accepted
0x024    BLOCKS_OUT      RO    0               status beats transferred
0x028    SUCCESSES       RO    0               status beats with success
0x02C    FALLBACKS       RO    0               status beats with fallback
0x030    CHANGED_BITS    RO    0               sum of change_count of status beats with success
0x034    LEN_ERRORS      RO    0               status beats with len_err
0x038    TAILS           RO    0               status beats with tail
0x040    SHADOW_0 .. 6   RO    0               snapshot of 0x020 .. 0x038, same order
=======  ==============  ====  ==============  ================================================

Unused bits read as zero. A read of SNAPSHOT returns zero. Counters are 32
bits wide and wrap, and are cleared only by reset. SUCCESSES, FALLBACKS and
TAILS add up to BLOCKS_OUT. Codeblocks in flight
counts codeblocks whose first beat was accepted and whose status beat was
not yet transferred, and idle is set when it is zero. It reaches at most 6:
one codeblock in each of stages 1 to 3, two in the output slots and one
whose status beat waits in the output skid buffer.

An access completes with o_pslverr high and changes nothing in these cases:

* a write of ETA above 4,
* a write of CHANGE_LIMIT above 5,
* a write of SOFT_LIMIT above 1023,
* a write of TAIL_LIMIT above 1023,
* a write to a read-only register,
* a read or write of an unmapped offset (read data zero).

5. Meetings on one resource
===========================

Where two requests meet in one cycle the outcome is fixed as listed below.

==================================================  =============================================
Meeting in one cycle                                Outcome
==================================================  =============================================
ETA, limit or TAIL_LIMIT write and the first beat   the codeblock uses the value before the write
SNAPSHOT write and a counter increment              the shadow gets the value before the
                                                    increment, and the increment appears in
                                                    the live counter and the next snapshot
Counter read and its increment                      the read returns the value before the
                                                    increment
Completing input beat and a status beat             both counters increment
==================================================  =============================================

6. Reset
========

The block has one reset, which clears every codeblock in flight, the
counters and the registers. In every cycle in which i_rst_n is low,
o_s_axis_tready, o_m_axis_tvalid and o_pready are low, so no port accepts or
offers a transfer. In the cycle in which i_rst_n rises, tready and o_pready
are high, and a beat offered in that cycle is accepted and starts a
codeblock. tready then follows section 2 (after a first beat with tlast it is
low for the fill beats from the next cycle). An APB access whose setup phase
is sampled with i_rst_n high completes normally, and the earliest such setup
phase is in the cycle in which i_rst_n rises. A reset in the middle of a
codeblock loses it, its pending completion and the beats already accepted.
