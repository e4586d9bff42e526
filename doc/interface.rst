=====================================
Penzance-TPC interface
=====================================

1 Ports of pz_link_top
======================

The link build's ports are listed below. Every input is sampled and every
output is driven on the rising edge of ``clk``.

==========================  ===  =====  ===============================================
Port                        Dir  Width  Meaning
==========================  ===  =====  ===============================================
clk                         in   1      clock, 480 MHz
rst_n                       in   1      asynchronous reset, active low, release synchronized by the integrator
s_axis_tvalid               in   1      soft input valid
s_axis_tready               out  1      soft input ready, high outside reset
s_axis_tdata                in   160    32 lanes of R, lane i in bits 5i+4 to 5i
s_axis_tuser                in   65     bit 0 start-of-block, bits 64 to 1 tag (read on the start beat)
m_axis_tvalid               out  1      hard output valid
m_axis_tready               in   1      hard output ready
m_axis_tdata                out  32     32 information bits, first bit in bit 0
m_axis_tlast                out  1      last beat of a frame
m_axis_tuser                out  97     bits 31 to 0 status, 95 to 32 tag (first beat only, zero elsewhere), 96 truncated (last beat of a cut frame)
psel                        in   1      APB4 select
penable                     in   1      APB4 enable
pwrite                      in   1      APB4 write
paddr                       in   12     APB4 byte address
pwdata                      in   32     APB4 write data
pstrb                       in   4      APB4 byte strobes
pprot                       in   3      APB4 protection, ignored
pready                      out  1      APB4 ready
prdata                      out  32     APB4 read data
pslverr                     out  1      APB4 error
irq                         out  1      interrupt, level, active high
s_axis_info_tvalid          in   1      information beat valid
s_axis_info_tready          out  1      information beat ready
s_axis_info_tdata           in   32     32 information bits, first bit in bit 0
s_axis_info_tuser           in   1      start-of-block, on the block's first information beat
m_axis_code_tvalid          out  1      code beat valid
m_axis_code_tready          in   1      code beat ready
m_axis_code_tdata           out  32     32 hard code bits, lane i = grid position 32*(q mod Br) + i, 1 = bit one
m_axis_code_tuser           out  1      start-of-block, on the block's first grid beat
m_axis_code_tlast           out  1      last grid beat of the block
==========================  ===  =====  ===============================================

2 Streams
=========

2.1 Soft input
--------------

A block is T consecutive beats, the first with ``s_axis_tuser[0]`` set, in
the grid order of the Penzance-TPC specification, section 3. The tag is
taken from the first beat. Lanes on shortened rows and positions are empty
and their content is ignored. ``s_axis_tready`` is high in every cycle
outside reset, so a beat is accepted whenever ``s_axis_tvalid`` is high.

The cases in which the input meets itself are settled as follows.

=========================================  ======================================
Case                                       Outcome
=========================================  ======================================
tvalid low in a cycle inside a block       block aborted in that cycle
start-of-block inside a block              old block aborted, new block starts
beat with no start-of-block outside block  discarded, discard counter increments
start-of-block on a block's T-th beat      old block aborted, new block starts
=========================================  ======================================

A block ends after its T-th beat, so a start-of-block that arrives right
after it starts a new block with no abort. The first block after reset gets
sequence number 0.

2.2 Hard output
---------------

A frame is ceil((k1-s1)*(k2-s2)/32) beats, the last with ``tlast``. The
first beat carries the status word below and the tag. With the sink ready,
the first beat is valid exactly L_LINK (or L_TOTAL) cycles after the first
input beat, and the following beats on consecutive cycles.

The status word fields are given below.

========  ==========  ===================================================
Bits      Field       Meaning
========  ==========  ===================================================
0         pass        every row and column of the decisions is a codeword
17:1      corrected   decisions that differ from the sign of R
23:18     reserved    zero
31:24     cfg_index   configuration index the block ran with
========  ==========  ===================================================

``m_axis_tuser[96]`` (truncated) is set only on the ``tlast`` beat of a frame
that was cut by an overrun.

2.3 Encoder streams
-------------------

The encoder has its own streams and its own code setting (ENC_CODE) and is
independent of the decoder streams. A block's information is
I = ceil((k1-s1)*(k2-s2)/32) beats on ``s_axis_info``, the first with
``s_axis_info_tuser`` set. Its bits are the information positions in
row-major order, bit 0 first, and the unused high bits of the last beat are
ignored. The block leaves on ``m_axis_code`` as its T grid beats in the order
of the Penzance-TPC specification, section 3, with shortened rows and
positions as 0, ``m_axis_code_tuser`` on beat 0 and ``m_axis_code_tlast`` on
beat T-1. With the sink ready, the grid leaves at one beat per cycle on
back-to-back blocks of any setting, and the first grid beat of a block that
finds the encoder idle is valid 8 cycles after its start-of-block beat is
accepted.

A block is open from its start-of-block beat until its I-th beat. The value
of ``s_axis_info_tready`` follows from that state and from
``s_axis_info_tuser`` in the same cycle, as the table below gives. The
buffer holds three words and is full only when the grid has taken fewer bits
than the beats brought or the sink has stalled.

=================  =================  =============================================
State              tuser              s_axis_info_tready
=================  =================  =============================================
in reset           any                low
no block open      0                  high, the beat is discarded
no block open      1                  high unless the buffer is full
block open         0                  high unless the buffer is full
block open         1                  low, the block is completed with zeros
completing         any                low
=================  =================  =============================================

The cases in which the information stream meets itself are settled as
follows.

=========================================  ======================================================
Case                                       Outcome
=========================================  ======================================================
tvalid low inside a block                  the encoder waits, nothing is lost
start-of-block inside an open block        the block is completed with zero information bits and
                                           leaves whole, the encoder error is reported (IRQ and
                                           sticky status), then the marked beat is accepted and
                                           starts the next block
start-of-block on the block's I-th beat    as above, with one zero word
beat with no start-of-block outside block  discarded, encoder discard counter increments
start-of-block beat and ENC_COMMIT write   the block runs with the old setting
in the same cycle
=========================================  ======================================================

A reset inside a block loses it. While ``rst_n`` is low,
``s_axis_info_tready`` and ``m_axis_code_tvalid`` are low, and after reset
the encoder waits for a start-of-block.

3 Reset
=======

While ``rst_n`` is low, ``s_axis_tready``, ``pready``, ``pslverr``,
``m_axis_tvalid`` and ``irq`` are low. At the first rising edge with
``rst_n`` high the block leaves reset. An APB access or a stream beat
presented in the cycle after that edge completes at the next edge.

4 Registers
===========

The registers sit on the APB4 port. Accesses complete with no wait state.
An access to an address not listed, or not word aligned, returns
``pslverr`` and reads zero. A
write to a read-only register is ignored without error. Byte strobes apply
to read-write registers, and a W1 bit acts only when its byte strobe is set.

4.1 Map
-------

The register map is given below.

=======  ==============  ====  ======================================================
Offset   Name            Type  Contents
=======  ==============  ====  ======================================================
0x000    ID              RO    [31:16] build (1 link, 2 terminal), [15:0] version
0x004    CTRL            W1    [0] COMMIT, [1] ENC_COMMIT, read as zero
0x008    STATUS          RO    [0] commit pending, [1] encoder commit pending,
                               [2] constant-delay active, [15:8] active cfg_index
0x00C    IRQ_STATUS      W1C   [0] abort, [1] overrun, [2] configuration error,
                               [3] discard, [4] block failed, [5] commit applied
0x010    IRQ_ENABLE      RW    same bits as IRQ_STATUS
0x014    CODE            RW    [1:0] row code, [15:8] s2, [17:16] column code, [31:24] s1
0x018    DECODE          RW    [1:0] patterns, [4] rule, [11:8] iterations, [16] constant delay
0x01C    TOTAL           RW    [19:0] programmed total, cycles
0x020    ENC_CODE        RW    encoder codes, same layout as CODE
0x040    HI0 to HI15     RW    at 0x040 + 4i: [4:0] alpha, [13:8] beta, [21:16] gamma
0x080    BLOCKS          RO    blocks whose input completed
0x084    ABORTS          RO    aborted blocks
0x088    OVERRUNS        RO    cut or dropped frames
0x08C    DISCARDS        RO    beats outside a block
0x090    FAILS           RO    frames released with pass = 0
0x0A0    ABORT_TAG_LO    RO    last aborted tag [31:0]
0x0A4    ABORT_TAG_HI    RO    last aborted tag [63:32]
0x0B0    LATENCY         RO    [19:0] natural latency of the build (L_LINK)
0x0B4    ACTIVE_TOTAL    RO    [19:0] total in force, L_LINK when constant delay is off
=======  ==============  ====  ======================================================

Code values are those of the specification's code table (0 for (32,26) to 3
for (256,247)). Patterns are 0 for 4, 1 for 8 and 2 for 16. Rule 0 is the
competitor rule and 1 the simplified rule. The link build reads HI0 to HI7 and
ignores the iteration field.

4.2 Reset values
----------------

The configuration resets to the (32,26) product code without shortening,
16 patterns, the competitor rule, 4 iterations, constant delay off, total
L_LINK and encoder (32,26) without shortening. The half-iteration parameters
reset to the values below.

=====  =====  =====  =====
HI     alpha  beta   gamma
=====  =====  =====  =====
0      0      10     30
1      4      15     30
2-15   8      18     30
=====  =====  =====  =====

4.3 Counters
------------

Counters are 32 bits and saturate. A write of any value clears a counter,
whatever the byte strobes. When a clear and an increment fall in the same
cycle, the counter reads 1 afterwards. Read data is registered at the end of
the APB setup cycle, so a read returns the value before any increment in its
setup or access cycle.

4.4 Interrupts
--------------

``irq`` is the OR of IRQ_STATUS AND IRQ_ENABLE. Both are registers, so
``irq`` changes in the cycle after the event or write that changes them. A
W1C write that meets a new event of the same bit in the same cycle leaves
the bit set. Bit 5 is set only by decoder commits.

4.5 Meeting requests
--------------------

The outcome where two requests meet on one register or resource is given
below.

=========================================================  =====================================================
Case                                                       Outcome
=========================================================  =====================================================
COMMIT write and start-of-block in the same cycle          block runs with the old active configuration, the
                                                           commit applies at the next start-of-block
COMMIT while a commit is pending                           a valid one replaces the pending one, an invalid one
                                                           is refused and the pending one stays
COMMIT and start-of-block in one cycle, older commit       the block runs with the older commit, the new one
pending and free to apply                                  stays pending
ENC_COMMIT with an invalid encoder code                    refused like COMMIT, configuration error set
COMMIT that lowers the total                               pending until the input has been idle for d cycles
                                                           (specification, section 9.3)
shadow write after COMMIT                                  affects only the next COMMIT
ENC_COMMIT and encoder block start in the same cycle       the encoder block runs with the old setting
counter read and increment in the same cycle               read returns the old value
counter clear and increment in the same cycle              counter reads 1
W1C and new event of the same bit in the same cycle        bit stays set
two events of one counter in the same cycle                both counted
=========================================================  =====================================================
