==============================================
Rabaul-LCC Soft-Output Viterbi Decoder Interface
==============================================

1. Ports
========

``rbl_sova_top`` has one clock, one synchronous active-low reset, an
AXI4-Stream input, an AXI4-Stream output and an APB4 slave. Its ports are
given in the table below.

=====================  ====  ==========  ===============================================
Port                   Dir   Width       Use
=====================  ====  ==========  ===============================================
i_clk                  in    1           clock, 80 MHz
i_rst_n                in    1           synchronous reset, active low
i_s_axis_tvalid        in    1           input beat valid
o_s_axis_tready        out   1           input beat accepted, from a register
i_s_axis_tdata         in    10          two received symbols, signed 5-bit LLRs
i_s_axis_tuser         in    1           on a tlast beat, the beat has one symbol
i_s_axis_tlast         in    1           last beat of a stream
o_m_axis_tvalid        out   1           output beat valid
i_m_axis_tready        in    1           output beat taken
o_m_axis_tdata         out   40          eight decoded-bit LLRs
o_m_axis_tuser         out   4           number of valid LLRs in the beat
o_m_axis_tlast         out   1           beat with the stream's last LLR
i_psel                 in    1           APB4 select
i_penable              in    1           APB4 enable
i_pwrite               in    1           APB4 write
i_paddr                in    12          APB4 byte address
i_pwdata               in    32          APB4 write data
i_pstrb                in    4           APB4 write strobes, ignored
i_pprot                in    3           APB4 protection, ignored
o_prdata               out   32          APB4 read data
o_pready               out   1           APB4 ready
o_pslverr              out   1           APB4 error
=====================  ====  ==========  ===============================================

A transfer on either stream takes place in a cycle in which valid and ready
are both high. The outputs that depend on inputs in the same cycle are those
of the other blocks: ``o_pready`` equals ``i_rst_n``, ``o_s_axis_tready`` and
``o_m_axis_tvalid`` are ``i_rst_n`` AND a register, and ``o_prdata`` and
``o_pslverr`` depend on ``i_rst_n``, ``i_psel`` and ``i_penable``. No other
input reaches an output in the same cycle.

2. Input stream
===============

A beat carries two received symbols in transmission order, the earlier in
``i_s_axis_tdata[9:5]`` and the later in ``i_s_axis_tdata[4:0]``. A beat
with tlast and ``i_s_axis_tuser`` set carries the earlier symbol only, and
its bits 4:0 are ignored. ``i_s_axis_tuser`` is ignored on every other beat.
A stream is the beats from the first beat after reset or after a tlast beat
up to and including the next tlast beat.

The settings RATE, G2_INVERT, OUT_GAIN, AUTO_SYNC, LOCK_WINDOW and
LOCK_THRESHOLD are sampled in the cycle in which a stream's first beat is
accepted, and hold for the whole stream. A write in that cycle or later
affects the next stream.

``o_s_axis_tready`` is low while ``i_rst_n`` is low, while the symbol buffer
cannot take two more symbols, and from the cycle after a tlast beat is
accepted until the stream's last flush step is issued
(``doc/sova_specification.rst``, section 4.3). It does not depend on the
beat on the port. With the source valid on every cycle and credit available
the block takes one beat per cycle at rate 1/2.

3. Output stream
================

A beat carries eight LLRs. Lane b sits in ``o_m_axis_tdata[5b+4:5b]``, and
lane 7 holds the earliest LLR, as the Reed-Solomon block takes its input.
Every LLR is a signed 5-bit value in -15 .. 15, positive favouring 0.
``o_m_axis_tuser`` holds the number of valid LLRs in the beat, 8 on every
beat except the stream's last, which has tlast and holds 1 .. 8 valid LLRs
in its upper lanes and zero in the others. Streams never share a beat, and
streams leave in the order they arrived. A stream of N steps gives exactly
N LLRs.

The beat on the port is held, unchanged, until ``i_m_axis_tready`` takes it.

4. Registers
============

The registers are given in the table below. Addresses are byte addresses.
Reads of write-only registers return 0.

=======  ===============  ====  ==============  ================================================
Address  Name             Type  Reset           Fields
=======  ===============  ====  ==============  ================================================
0x000    RATE             RW    0               [2:0] 0 rate 1/2, 1 2/3, 2 3/4, 3 5/6, 4 7/8
0x004    G2_INVERT        RW    1               [0] negate C2 at rate 1/2
0x008    OUT_GAIN         RW    8               [5:0] LLR gain, 3 fraction bits
0x00C    SNAPSHOT         WO    0               [0] write 1 to copy all counters to the shadows
0x010    STATUS           RO    1               [0] idle, [1] locked, [6:4] phase
0x014    BUILD_ID         RO    build           [7:0] L, [15:8] U, [19:16] K, [23:20] DIFF_W,
                                                [27:24] version 1
0x018    SYNC_CTRL        RW    1               [0] AUTO_SYNC, slip automatically on a loss
0x01C    LOCK_WINDOW      RW    256             [11:0] positions per window, 32 .. 4095
0x020    LOCK_THRESHOLD   RW    63              [11:0] most disagreements of a locked window
0x024    SLIP             WO    0               [0] write 1 to request a slip
0x040    BEATS_IN         RO    0               input beats accepted
0x044    BITS_OUT         RO    0               valid LLRs of output beats transferred
0x048    STREAMS          RO    0               output beats with tlast transferred
0x04C    DISAGREEMENTS    RO    0               disagreements counted in windows
0x050    SLIPS            RO    0               slips applied
0x054    LOCK_LOSSES      RO    0               windows that ended a lock
0x080    SHADOW_0 .. 5    RO    0               snapshot of 0x040 .. 0x054, same order
=======  ===============  ====  ==============  ================================================

Bits of a register that the table does not name read 0 and are ignored on
writes. The counters are 32 bits wide and wrap. A write to RATE above 4, to
LOCK_WINDOW below 32, to a read-only register, or to an address the table
does not list, and a read of an address the table does not list, completes
with PSLVERR and changes nothing. The range checks apply to the named
field, so a write of 0x12 to RATE selects rate 3/4 and a write of 0x1010 to
LOCK_WINDOW is refused. Every access completes in its first access cycle
(``o_pready`` is high in every cycle out of reset). An access phase whose
setup phase was not sampled with ``i_rst_n`` high, or that was held through
a reset, reads zero, changes nothing and completes with PSLVERR.

A read or SNAPSHOT whose access phase is in cycle c counts the events of the
cycles up to c - 2, and STATUS shows the block as it stood after cycle
c - 2.

STATUS.idle is set when no stream is in progress, no flush step is owed and
every LLR has left the output port. STATUS.locked is the lock state of the
node synchronizer, which a stream's first position clears. STATUS.phase is
the number of slips applied in the current stream modulo its symbols per
period.

5. Meetings on one resource
===========================

The outcome of events that meet in one cycle is given in the table below.

==================================================  =============================================
Events in one cycle                                 Outcome
==================================================  =============================================
SNAPSHOT write and a counter increment              the shadow takes the count before the
                                                    increment, the counter takes it
Counter or STATUS read and a port event             the read returns the value before the event,
                                                    and also for an event one cycle earlier
A settings write and a stream's first beat          the stream takes the old value
SLIP write and a step formed in that cycle          the slip applies to the next step
Requested and automatic slip at one step            one slip, counted once
Two SLIP writes before a step is formed             one slip
==================================================  =============================================

6. Reset
========

Reset clears the pipeline, the symbol buffer, the credit, the path metrics,
both register-exchange memories, the output FIFO, the node synchronizer,
the registers and the counters. It holds ``o_s_axis_tready``,
``o_m_axis_tvalid`` and ``o_pready`` low. It does not clear the SRAM rows
of the delay line, which are counted as flush steps until 66 steps have been
written after reset. In every cycle in which ``i_rst_n`` is low no port
accepts or offers a transfer. ``o_s_axis_tready`` is high already in the
cycle in which ``i_rst_n`` rises, so the input stream may accept a first
beat in that cycle, and an APB access whose setup phase is in that cycle
completes normally in the next. A stream in progress at reset is lost with
its LLRs not yet transferred, and the next beat starts a new stream.
