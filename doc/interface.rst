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
s_axis_tready               out  1      soft input ready, high outside reset (link build)
s_axis_tdata                in   160    32 lanes of R, lane i in bits 5i+4 to 5i
s_axis_tuser                in   70     bit 0 start-of-block, bits 64 to 1 tag, bits 69 to 65 combining request (read on the start beat, section 2.1)
m_axis_tvalid               out  1      hard output valid
m_axis_tready               in   1      hard output ready
m_axis_tdata                out  32     32 information bits, first bit in bit 0
m_axis_tlast                out  1      last beat of a frame
m_axis_tuser                out  101    bits 31 to 0 status, 95 to 32 tag and 100 to 97 iterations, all on the first beat only and zero elsewhere, and bit 96 truncated (last beat of a cut frame)
m_axis_tsoft                out  224    soft value of each information bit, field i in bits 7i+6 to 7i for ``m_axis_tdata`` bit i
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

A soft field is 7-bit two's complement, from -63 to +63, with positive
values for bit 0. It is the soft value that the Penzance-TPC specification
gives in section 4, step 11, for the bit's position in the last
half-iteration. The fields of a beat are valid with its ``tvalid``, held with
its bits while ``tready`` is low, and zero past the frame's last bit. The
hard bit in ``m_axis_tdata`` stays the decision even where the field's sign
opposes it. A cut frame keeps the fields of the beats that it sends.

The terminal build's top, ``pz_term_top``, has the same ports without the
encoder streams (``s_axis_info_*`` and ``m_axis_code_*``) and without
``m_axis_tsoft``. Its ``s_axis_tready`` follows the slot rule of section 2.1
instead of being held high.

1.1 Port timing
---------------

Both builds are timed against the 2,083 ps period of ``clk`` with a clock
uncertainty of 50 ps. Each port is given a maximum and a minimum delay
outside the block, in picoseconds from the rising edge of ``clk``, so that
the logic on the integrator's side of a port may take 625 ps of the period
and every signal that crosses a port is held for 100 ps after the edge.
Data inputs are every input but ``clk`` and ``rst_n``. The budget of each
port group is given below.

===========  =====  =====  ======  ======  ==================================================
Ports        Input  Input  Output  Output  For the integrator
             max    min    max     min
===========  =====  =====  ======  ======  ==================================================
data inputs  625    100                    each input must settle within 625 ps of the edge
                                           and be held until 100 ps after it
outputs                    625     -100    the path from an output to its capturing register
                                           may take 625 ps, setup included, and the output is
                                           held until 100 ps after the edge
``rst_n``    625    100                    asynchronous clear, timed as given below
===========  =====  =====  ======  ======  ==================================================

In layout every output also drives a load of 2.0 fF, so an output with a
larger load is slower than layout timed it.

A low ``rst_n`` clears the block at once. Its release must be synchronized
to ``clk`` by the integrator and reach the block within 625 ps of the edge.
Synthesis leaves ``rst_n`` untimed, because its fan-out is buffered only at
placement. Layout times its recovery from the clock tree on, against the
input delay of 625 ps. Removal is left untimed at a unit's edge, where an
input delay against an ideal clock misses every removal check by the clock
tree's latency. Removal must therefore be timed at the integrating top,
where the reset synchronizer shares that latency.

Layout takes the block unit by unit and applies the same budget at the edge
of every unit. The minimum delays compose, because every unit output is
held for the 100 ps after the edge that every unit input assumes. The
maximum delays do not compose by themselves. A unit may take up to 1,408 ps
(2,083 - 625 - 50) on its own side of a port, so a path through two units
that each take more than 625 ps of it would exceed the period. Paths
between units are timed only in the synthesis of each whole build (README,
section 3.1).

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

The start beat also carries the block's combining request, whose fields are
given below. With all three fields zero the block is decoded as without soft
combining. Section 5 gives the outcomes.

=======  =========  ======================================================
Bits     Field      Meaning
=======  =========  ======================================================
65       keep       keep the block in a free buffer if it fails its final
                    check
66       combine    combine the block with buffer ``index``
69:67    index      buffer to combine with
=======  =========  ======================================================

The rules above are those of the link build. In the terminal build a block
can start only at a free pass-0 slot of the one engine, so
``s_axis_tready`` is high only in the first cycle of a free slot and during
the beats of a block in progress (Penzance-TPC specification, section 13.4).
While a block is in progress, ``s_axis_tready`` is low in a cycle that
presents ``s_axis_tvalid`` with ``s_axis_tuser[0]`` set, so a start-of-block
inside a block is not accepted. The block is aborted in that cycle, and the
marked beat is accepted at the next free slot as a new block. A beat without
a start-of-block accepted at a slot start is discarded and counted.

2.2 Hard output
---------------

A frame is ceil((k1-s1)*(k2-s2)/32) beats, the last with ``tlast``. The
first beat carries the status word below, the tag and the iterations that
the block ran. With the sink ready,
the first beat is valid exactly L_LINK (or L_TOTAL) cycles after the first
input beat, and the following beats on consecutive cycles.

The status word fields are given below.

========  ==========  ===================================================
Bits      Field       Meaning
========  ==========  ===================================================
0         pass        every row and column of the decisions is a codeword
17:1      corrected   decisions that differ from the sign of R
19:18     comb        combining outcome: 0 none, 1 combined, 2 missed,
                      3 refused
20        kept        the block failed and is held in buffer kept_index
23:21     kept_index  buffer that holds the block, zero when kept is 0
31:24     cfg_index   configuration index the block ran with
========  ==========  ===================================================

``m_axis_tuser[96]`` (truncated) is set only on the ``tlast`` beat of a frame
that was cut by an overrun.

``m_axis_tuser[100:97]`` holds the iterations run, from 1 to 8, on the first
beat of every frame and zero on the other beats. The link build always gives
4. The terminal build gives the configured count I, or the iteration after
which the block terminated early (Penzance-TPC specification, section 18).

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
``rst_n`` high the block leaves reset with every combining buffer free. An
APB access or a stream beat presented in the cycle after that edge completes
at the next edge, except
a COMMIT in the terminal build, which takes the wait states of section 4.6.
Every register takes its reset value of section 4.1, and an access cut
by reset has no effect.

4 Registers
===========

The registers sit on the APB4 port. Accesses complete with no wait state,
except a COMMIT in the terminal build (section 4.6). An access to an address
not listed for the build, or not word aligned, returns ``pslverr`` and reads
zero. A write to a read-only register is ignored without error. Byte strobes
apply to read-write registers, and a W1 or W1C bit acts only when the strobe
of its byte is set.

4.1 Map
-------

The register map is given below. Access types are RO (read only), RW (read
and write), W1 (write 1 to act, reads zero), W1C (write 1 to clear) and RC
(read, any write clears). Registers marked link exist in the link build
only, and those marked terminal in the terminal build only.

=======  ============  ======  ============  =========================================================
Offset   Name          Access  Reset         Contents
=======  ============  ======  ============  =========================================================
0x000    ID            RO      0x00010004,   [31:16] build (1 link, 2 terminal), [15:0] version 4
                               0x00020004
0x004    CTRL          W1      0x00000000    [0] COMMIT, [1] ENC_COMMIT (link)
0x008    STATUS        RO      0x00000000    [0] commit pending, [1] encoder commit pending (link),
                                             [2] constant-delay active, [3] encoder error (link),
                                             [15:8] active cfg_index
0x00C    IRQ_STATUS    W1C     0x00000000    [0] abort, [1] overrun, [2] configuration error,
                                             [3] discard, [4] block failed, [5] commit applied,
                                             [6] encoder block done (link), [7] encoder error (link),
                                             [8] encoder discard (link), [9] combining missed or
                                             refused, [10] block not kept
0x010    IRQ_ENABLE    RW      0x00000000    same bits as IRQ_STATUS
0x014    CODE          RW      0x00000000    [2:0] row code, [15:8] s2, [18:16] column code, [31:24] s1
0x018    DECODE        RW      0x00000402,   [1:0] patterns, [4] rule, [5] combining rule,
                               0x01000402    [11:8] iterations, [16] constant delay,
                                             [20] early termination (terminal), [27:24] ET_MIN
                                             (terminal)
0x01C    TOTAL         RW      see below     [19:0] programmed total, cycles
0x020    ENC_CODE      RW      0x00000000    encoder codes, same layout as CODE (link)
0x040    HI0 to HI15   RW      section 4.2   at 0x040 + 4i: [4:0] alpha, [13:8] beta, [21:16] gamma
0x080    BLOCKS        RC      0x00000000    blocks whose input completed
0x084    ABORTS        RC      0x00000000    aborted blocks
0x088    OVERRUNS      RC      0x00000000    cut or dropped frames
0x08C    DISCARDS      RC      0x00000000    beats outside a block
0x090    FAILS         RC      0x00000000    frames with pass = 0 whose first beat enters the
                                             output FIFO, counted in the frame's due cycle (a
                                             frame dropped whole counts in OVERRUNS only)
0x094    ENC_BLOCKS    RC      0x00000000    encoded blocks whose last grid beat was accepted (link)
0x098    ENC_DISCARDS  RC      0x00000000    information beats outside an encoder block (link)
0x0A0    ABORT_TAG_LO  RO      0x00000000    last aborted tag [31:0]
0x0A4    ABORT_TAG_HI  RO      0x00000000    last aborted tag [63:32]
0x0B0    LATENCY       RO      see below     [19:0] natural latency of the active configuration
0x0B4    ACTIVE_TOTAL  RO      see below     [19:0] total in force, LATENCY when constant delay is off
0x0C0    COMB_HELD     RO      0x00000000    [NB-1:0] buffer b is HELD (section 5)
0x0C4    COMB_RELEASE  W1      0x00000000    [NB-1:0] free buffer b (section 5)
0x0C8    COMB_MISSES   RC      0x00000000    combining requests missed or refused
0x0CC    NOT_KEPT      RC      0x00000000    failed blocks to keep that found no free buffer
0x0D0    ET_BLOCKS     RC      0x00000000    blocks terminated early (terminal)
0x0D4    ET_BYPASSES   RC      0x00000000    bypass passes run (terminal)
=======  ============  ======  ============  =========================================================

A code field holds the code index {t - 1, m - 5} of the Penzance-TPC
specification, sections 2.1 and 17.1, so bit 2 (row) and bit 18 (column) are
t - 1. The eight codes and the builds that hold them are listed below. A top
built at a smaller N_MAX holds the codes with n <= N_MAX, of either t.

=====  ==========  ===  ==========  ==============
Index  (n, k)      t    Link build  Terminal build
=====  ==========  ===  ==========  ==============
0      (32, 26)    1    yes         yes
1      (64, 57)    1    yes         yes
2      (128, 120)  1    yes         yes
3      (256, 247)  1    no          yes
4      (32, 21)    2    yes         yes
5      (64, 51)    2    yes         yes
6      (128, 113)  2    yes         yes
7      (256, 239)  2    no          yes
=====  ==========  ===  ==========  ==============

Patterns are 0 for 4, 1 for 8 and 2 for 16. Rule 0 is the
competitor rule and 1 the simplified rule. Combining rule 0 is the saturated
sum and 1 the rounded mean. NB is 8 in the link build and 4 in the terminal
build. The link build reads HI0 to HI7 and
ignores the iteration field. The terminal build reads HI0 to HI15, one set per
pass.

With DECODE[20] set, the terminal build stops decoding a block after
iteration i once its decisions form a codeword, i is below I and i is at
least ET_MIN (Penzance-TPC specification, section 18). ET_BLOCKS counts
each block so terminated, in the cycle after the check result that
terminates it.
ET_BYPASSES counts each later pass of such a block, when its first beat
enters the engine. The link build reads DECODE[20] and DECODE[27:24] as
zero and ignores writes to them.

Fields not listed read zero and ignore writes. STATUS[3] is IRQ_STATUS[7]
seen through STATUS, so it is cleared only through IRQ_STATUS.

In the link build TOTAL, LATENCY and ACTIVE_TOTAL reset to L_LINK, which
follows the top's N_MAX (Penzance-TPC specification, sections 6.2, 16.5 and
17.7) as the table below gives. In the terminal build TOTAL resets to
4,622 (0x0000120E) at every N_MAX, and LATENCY and ACTIVE_TOTAL reset to
L_TERM of the reset configuration at the top's N_MAX (3,180 cycles at
N_MAX = 256 and 944 at N_MAX = 64), and follow a configuration applied at a
block start from the sixth cycle after that start.

The link build's reset values at each N_MAX are listed below.

=====  ======  ==========
N_MAX  L_LINK  Reset word
=====  ======  ==========
32     602     0x0000025A
64     1,434   0x0000059A
128    4,622   0x0000120E
=====  ======  ==========

4.2 Reset values
----------------

The configuration resets to the (32,26) product code without shortening,
16 patterns, the competitor rule, 4 iterations, constant delay off, the
total of section 4.1 and encoder (32,26) without shortening, in both
builds. The terminal build also resets to early termination off with
ET_MIN = 1. The half-iteration parameters reset to the values below.

=====  =====  =====  =====  ============
HI     alpha  beta   gamma  Word
=====  =====  =====  =====  ============
0      0      10     30     0x001E0A00
1      4      15     30     0x001E0F04
2-15   8      18     30     0x001E1208
=====  =====  =====  =====  ============

4.3 Commit checks
-----------------

COMMIT and ENC_COMMIT are checked in the cycle in which their write
completes, as the table below gives. A refused request sets
IRQ_STATUS[2] and changes no pending or active copy. Both bits may be set in
one write, and each is then checked and applied on its own.

===========  ======================================================================
Request      Accepted when
===========  ======================================================================
COMMIT       both codes of length at most N_MAX (128 link, 256 terminal), of
             either t, s1 and s2 at most k - 1 with k of the code's own t,
             patterns not 3, in the terminal build iterations 1 to 8 and, with
             early termination on, ET_MIN 1 to 8, and with constant delay on,
             L <= TOTAL <= L + P_MAX, where L is L_LINK or L_TERM of the shadow
             and P_MAX is 1,024 (link) or 65,536 (terminal)
ENC_COMMIT   link build only: both encoder codes of length at most N_MAX, s1
             and s2 at most k - 1 with k of the code's own t
===========  ======================================================================

4.4 Counters
------------

Counters are 32 bits and saturate. A write of any value clears a counter,
whatever the byte strobes. Read data is registered at the end of the APB
setup cycle, so a read returns the value before any increment in its setup
or access cycle. Each counter has one source and counts at most one event a
cycle.

4.5 Interrupts
--------------

``irq`` is the OR of IRQ_STATUS AND IRQ_ENABLE. Both are registers, so
``irq`` changes in the cycle after the event or write that changes them.
Bits 0, 1, 3, 4, 6, 8, 9 and 10 are set by the events that ABORTS,
OVERRUNS, DISCARDS, FAILS, ENC_BLOCKS, ENC_DISCARDS, COMB_MISSES and
NOT_KEPT count, in the cycle in which they count. Bit 5 is set only by
decoder commits. Bits 6 to 8 and their enables read zero in the terminal
build.

4.6 COMMIT wait states (terminal build)
---------------------------------------

The terminal build checks the total against L_TERM of the shadow, which the
latency controller computes in a pipeline. A COMMIT write holds ``pready``
low until that pipeline has settled. It completes no earlier than the eighth
rising edge after the completion of the last write that changed a checked
field (the code, shortening, iteration, constant-delay or total field), so a
COMMIT issued directly after such a write takes 6 wait states. A write that
leaves these fields unchanged, or a write to HI0 to HI15, adds none. After
reset the last rising edge with ``rst_n`` low counts as such a write, so a
COMMIT presented in the first cycle after reset takes 5 wait states. The
link build never adds a wait state.

4.7 Meeting requests
--------------------

The outcome where two requests meet on one register or resource is given
below. A cycle means the cycle in which the APB write completes.

==========================================================  ======================================================
Case                                                        Outcome
==========================================================  ======================================================
COMMIT and start-of-block in one cycle                      block runs with the old active configuration, and
                                                            the commit applies at a later start-of-block
COMMIT and start-of-block in one cycle, older commit        the block runs with the older commit, and the new one
pending and free to apply                                   stays pending
COMMIT while a commit is pending                            a valid one replaces the pending one, an invalid one
                                                            is refused and the pending one stays
COMMIT that lowers the total in force (link), by d cycles   pending until the input has been idle for d cycles
below that of the configuration active after the COMMIT's   (specification, section 9.3)
cycle
COMMIT that lowers nothing (link), such as a TOTAL change   applies at the first start-of-block after the
with constant delay off before and after                    COMMIT's cycle
COMMIT and drain (terminal)                                 the pending commit is offered only while ``drained``
                                                            is high, and no block starts while ``cfg_wait`` is
                                                            high and ``drained`` low (specification, section 9.5)
start-of-block during the wait states of a COMMIT           block runs with the old active configuration
shadow write after COMMIT                                   affects only the next COMMIT
ENC_COMMIT and encoder block start in one cycle             the encoder block runs with the encoder pending copy
                                                            if one was pending before, else the active one, and
                                                            the new setting is pending for the next encoder block
ENC_COMMIT while an encoder commit is pending               a valid one replaces it
COMMIT and ENC_COMMIT in one write                          each is checked and applied on its own
ENC_COMMIT and decoder start-of-block                       independent, neither affects the other
counter read and increment in one cycle                     read returns the old value
counter clear and increment in one cycle                    counter reads 1
W1C and new event of the same bit in one cycle              bit stays set
IRQ_ENABLE write and event in one cycle                     ``irq`` follows both in the next cycle
COMB_RELEASE of buffer b during a combining read of b, or   the release takes effect when the read ends, and b
in the cycle of the start-of-block that starts the read     is then FREE whether the block completed or aborted
COMB_RELEASE of a FREE or FILLING buffer, also in the       no effect, and b becomes HELD as its kept frame
cycle in which b becomes HELD                               starts
start-of-block that combines with b, and a change of b's    the start sees b's state before the change
state (release, kept frame start, combining end) in one
cycle
COMB_HELD read in the cycle of a change of a buffer         read returns the state in the APB setup cycle
LATENCY or ACTIVE_TOTAL read within 5 cycles of a           terminal build: returns the value before the
start that applies a commit                                 commit
==========================================================  ======================================================

5 Soft combining
================

5.1 Buffers
-----------

The block holds NB buffers, each of which can keep the soft input R of one
failed block. A buffer is FREE, FILLING or HELD, and every buffer is FREE
after reset. A block with keep set takes the FREE buffer of lowest index in
the cycle of its first last-half-iteration engine output beat (s_8 + L_ENG
in the link build, S_(2I-1) + L_ENG in the terminal build, Penzance-TPC
specification, section 16.5). If the block passes its final check, the
buffer is FREE from the cycle after the check result (specification,
section 8.1). If it fails, its frame's status word has kept set and
kept_index naming the buffer, and the buffer is HELD from the frame's due
cycle, the first cycle in which the frame's first beat can be valid on
``m_axis``. A frame that is dropped whole by an overrun frees its buffer
instead, from the same cycle. A block with keep set that finds no buffer
FREE at its take cycle, and then fails, is not kept. Its frame has
kept = 0, and NOT_KEPT increments and IRQ_STATUS[10] is set in the cycle
after its check result.

COMB_HELD shows the HELD buffers. A FILLING buffer reads as 0, so a buffer
reads 1 only after its index has been reported in a status word.

5.2 Combining
-------------

A block with combine set is decoded from the combination of its own R with
the R held in buffer ``index``, by the combining rule of DECODE[5]
(Penzance-TPC specification, section 16.3). The request is decided on the
start beat from the buffer states of the cycle before, as the table below
gives. The outcome is reported in the status word's comb field.

==============================================  ==========  =========================================
Request on the start beat                       comb        Buffer
==============================================  ==========  =========================================
combine = 0                                     0 none      none read
combine = 1, index < NB, buffer HELD with the   1 combined  FREE in the cycle after the block's T-th
block's codes (t included) and shortenings                  beat is accepted, still HELD if the block
                                                            aborts
combine = 1, index < NB, buffer FREE or         2 missed    unchanged
FILLING, or codes (t included) or shortenings
differ
combine = 1, index >= NB                        3 refused   nothing read or written
==============================================  ==========  =========================================

A missed or refused block increments COMB_MISSES and sets IRQ_STATUS[9]
in the cycle after its T-th beat is accepted. An aborted block is never
counted. A combined block is never written back into its buffer. If it
fails again and has keep set, it is kept in a newly taken buffer, which can
be the one it freed.

5.3 Release
-----------

A write of 1 to bit b of COMB_RELEASE frees buffer b at the end of the
write's access cycle if it is HELD. Bits at and above NB are ignored.
Section 4.7 gives the cases in which a release meets a combining read or
another change of the buffer.
