==============================
Penzance-TPC specification
==============================

1 Block
=======

Penzance-TPC is a soft-decision block turbo codec for product codes whose rows
and columns are extended BCH codes of minimum distance 4. The decoder is the
iterative Chase-Pyndiah algorithm (Adde, Pyndiah, Inisan and Sichez,
"Conception d'un turbo décodeur de code produit", GRETSI 1997, section 2),
built as a chain of half-iteration engines. Every block leaves the decoder a
fixed number of cycles after it entered, whatever it contains.

Both builds are made from one source and differ in their top module, as the
following table shows.

========  =============  ===============================  ======  ==========================
Build     Top            Contents                         Codes   Input rate
========  =============  ===============================  ======  ==========================
link      pz_link_top    encoder, 8 chained engines       n<=128  32 values every cycle
terminal  pz_term_top    1 engine, 1 to 8 iterations      n<=256  32/(2I) values per cycle
========  =============  ===============================  ======  ==========================

There is one clock, ``clk`` (480 MHz on ASAP7 at the slow corner, 2,083 ps),
and the APB port runs on it. There is one asynchronous active-low reset,
``rst_n``, whose release the integrator synchronizes to ``clk``.

The build parameters are listed below. N_MAX is the largest code length,
B_MAX = N_MAX/32 the largest number of beats in a line and
T_MAX = 32*B_MAX^2 the largest block time.

==============  ======  ========  ==========================================
Parameter       Link    Terminal  Meaning
==============  ======  ========  ==========================================
N_MAX           128     256       largest component code length
B_MAX           4       8         beats per line, largest code
T_MAX           512     2048      cycles per block, largest code
L_ENG           32      36        engine latency, B_MAX + 28
L_TP            520     2056      transpose latency, T_MAX + 8
L_COMB          10      14        combining store read lead, B_MAX + 6
P_MAX           1024    65536     largest constant-delay pad
HI              8       16        half-iteration parameter sets
==============  ======  ========  ==========================================

Both tops take N_MAX as a parameter, and every latency constant and store
size of a top follows from its own N_MAX (sections 6.2, 7.2, 8.5 and 8.7).

2 Codes and formats
===================

2.1 Component codes
-------------------

A component code is eBCH(n, k) with n = 2^m and k = n - m - 1. It is the
cyclic Hamming code of length n - 1 extended by an overall even parity. The
four codes and their primitive polynomials are listed below. These are the
Conway polynomials, which are also the default field polynomials of the
galois library used for the independent cross-check.

=====  ====  ==========  ====================================  ============
Code   m     (n, k)      Primitive polynomial                  Field value
=====  ====  ==========  ====================================  ============
0      5     (32, 26)    x^5 + x^2 + 1                         0x25
1      6     (64, 57)    x^6 + x^4 + x^3 + x + 1               0x5B
2      7     (128, 120)  x^7 + x + 1                           0x83
3      8     (256, 247)  x^8 + x^4 + x^3 + x^2 + 1             0x11D
=====  ====  ==========  ====================================  ============

Codes are systematic. In a line, positions 0 to k-1 hold information,
positions k to n-2 hold the BCH parity and position n-1 holds the overall
parity. Position j < n-1 stands for the coefficient of x^(n-2-j), so
information comes first, highest degree first, as in the galois library's
systematic encoder. The column of the parity-check matrix H for position j is

* h(j) = a^(n-2-j), an m-bit field element (a is a root of the polynomial),
  for 0 <= j <= n-2,
* h(n-1) = 0.

The syndrome of a hard word y is S = XOR of h(j) over every j with y_j = 1,
and its parity is Q = XOR of every y_j. A word is a codeword when S = 0 and
Q = 0.

2.2 Product code and shortening
-------------------------------

A block is an n1 x n2 array. Each row is a codeword of the row code (n2, k2)
and each column a codeword of the column code (n1, k1). Information fills
rows 0 to k1-1 and positions 0 to k2-1 of those rows. Shortening by s1 and s2
(0 <= s <= k-1) forces rows 0 to s1-1 and positions 0 to s2-1 to zero. These
shortened rows and positions are never transmitted as information and are
known to the decoder as zero.

2.3 Number formats
------------------

Every signed value is two's complement. A soft value is positive for bit 0.
The formats used by the decoder are given below.

=========  =====  ==================  =========================================
Value      Bits   Range               Notes
=========  =====  ==================  =========================================
R          5      -15 to 15           input -16 is read as -15
W          6      -31 to 31           extrinsic value, symmetric saturation
R'         7      -63 to 63           R + alpha*W, symmetric saturation
\|R'|      6      0 to 63             reliability
metric     9      0 to 378            sum of at most six \|R'| values
F          6      0 to 63             reliability after saturation
alpha      5      0 to 31/16          unsigned, 4 fraction bits
beta       6      0 to 63             unsigned, metric units
gamma      6      0 to 63             unsigned, metric units
=========  =====  ==================  =========================================

A full-confidence zero is R = +15. A shortened position leaves every engine
with W = +31 and decision 0.

3 Block grid
============

All traffic inside the block moves whole beats of 32 positions. A block is
carried as a grid of 32*Bc rows by Br beats, where

* Br = ceil((n2 - s2)/32) beats per row,
* Bc = ceil((n1 - s1)/32) beats per column,
* T = 32*Br*Bc cycles per block.

The grid holds the last 32*Bc rows of the code and the last 32*Br positions of
each row. Grid row g_r is code row n1 - 32*Bc + g_r and grid position g_p is
code position n2 - 32*Br + g_p. Code rows and positions below the grid are
shortened and never move.

The input carries every grid position in row-major order. Beat q of a block
holds grid row floor(q/Br) and grid positions 32*(q mod Br) to
32*(q mod Br) + 31, with lane i holding position 32*(q mod Br) + i. Lanes that
fall on shortened positions or shortened rows are empty lanes. The input
formatter ignores what they hold and inserts +15, a full-confidence zero.
Every code, shortened or not, therefore runs at one grid beat per cycle with
input ready held high and blocks back to back.

A source that sent only transmitted values would outrun the engines on every
shortened code. The engine rate is fixed by the code length (a line every
n/32 cycles), so a block's decoding time is its grid time whatever its
shortening. For example, at n - s = 7 a dense source would need 4.6 lines
decoded per cycle.

4 Half-iteration algorithm
==========================

One half-iteration decodes every line of the block along one axis (rows in
odd half-iterations 1, 3, 5, 7, columns in even ones). A line is a codeword
of length n with shortening s, seen through its grid window of 32*B
positions. The steps below are bit-exact. Position j is the code position,
and shortened positions are those with j < s.

1. **Soft input.** With the half-iteration's alpha and the previous
   half-iteration's W (zero for the first one),
   ``aw = (alpha*W + 8) >>> 4`` (arithmetic shift, so rounding is half up),
   ``R' = sat63(R + aw)``, ``y = (R' < 0)`` and ``mag = |R'|``.
   At shortened positions y is forced to 0.
2. **Line syndrome.** S and Q of y over the whole line (section 2.1).
3. **Least reliable positions.** LRP0 to LRP3 are the four unshortened
   positions with the smallest (mag, j) in that order, so ties go to the
   lowest position. LRP0 is the least reliable. When fewer than four
   unshortened positions exist, the missing LRPs are invalid. This cannot
   happen for a valid configuration, which has at least m + 2 unshortened
   positions.
4. **Test patterns.** Pattern t, for t = 0 to P-1 with P = 4, 8 or 16,
   flips LRPi for every bit i set in t. A pattern that flips an invalid LRP
   is rejected. Its syndrome and parity are
   ``S_t = S xor (XOR of h(LRPi), i in t)`` and
   ``Q_t = Q xor popcount(t) mod 2``.
5. **Algebraic decoding.** Single-error correction with the extended parity
   check:

   ======  ======  =============================================
   S_t     Q_t     Outcome
   ======  ======  =============================================
   0       0       codeword, no correction
   not 0   1       correct position c = n-2-log_a(S_t)
   0       1       correct position c = n-1
   not 0   0       rejected
   ======  ======  =============================================

   A correction at a shortened position (c < s) is rejected. Positions outside
   the grid are shortened, so this also rejects them.
6. **Candidate.** A valid candidate is held as the set of positions at which
   it differs from y. When c coincides with a valid LRPi that t flips, the
   correction removes that flip. When c coincides with an LRP that t does not
   flip, it adds that flip. Otherwise c is one extra flipped position. The
   metric is the sum of mag over the set, which is the incremental Euclidean
   metric, with the correction position's mag read from the line.
7. **Decision.** Cd is the valid candidate of smallest metric Md, ties to
   the lowest pattern index. When no pattern yields a codeword, Cd = y and
   F = beta on every position, under either rule.
8. **Reliability, competitor rule.** For each position j, Mc(j) is the
   smallest metric of a valid candidate that differs from Cd at j. Then
   ``F_j = min(Mc(j) - Md, 63)``, or beta when no such candidate exists.
   Only the LRPs and correction positions can have a competitor.
9. **Reliability, simplified rule.** When the line syndrome is zero
   (S = 0 and Q = 0), F_j = gamma on every position. Otherwise the competitor
   Cc is the valid candidate of smallest metric Mc among those whose flip set
   differs from that of Cd, ties to the lowest pattern index. Then
   ``F_j = min(Mc - Md, 63)`` where Cc differs from Cd and beta elsewhere, or
   beta everywhere when no such candidate exists.
10. **Extrinsic output.** ``W_j = sat31(F_j*(1 - 2*Cd_j) - R'_j)`` and the
    decision is ``D_j = Cd_j``. Shortened positions leave with W = +31 and
    D = 0 and never flip.
11. **Soft output.** With ``d_j = 1 - 2*D_j``, the soft value is
    ``F_j*d_j`` where F_j is a measured gap, that is step 8 with a competitor
    at j or step 9 at a position where Cc differs from Cd. Where F_j is the
    constant beta or gamma, including every position of a line with no
    codeword, the soft value is ``sat63(R'_j + F_j*d_j)`` with R'_j from
    step 1. The value is 7 bits, -63 to 63, and -64 never occurs. Shortened
    positions leave with +63.

A line that lies wholly in the other axis's shortening (a void line, for
example grid row g_r whose code row is below s1) is not decoded. It leaves
with W = +31, D = 0 and soft value +63 on every position.

Only the soft value of the last half-iteration reaches the output, in the
link build. A constant F alone would give most bits one value whatever their
evidence, so R' is kept where no gap was measured. The sign of the soft value
can differ from D_j where F_j is a constant smaller than \|R'_j| and R'_j
opposes the decision. This happens to a bit that Cd flips where no valid
candidate differs from Cd, and under the simplified rule to a bit that Cd and
Cc both flip.

The competitor rule follows the reference document's steps 6 to 8, with the
factor 1/4 absorbed because the incremental metric is a quarter of the squared
Euclidean distance difference. The simplified rule is the reference document's
section 3 simplification. There, the competitor is the codeword nearest to Cd
among the decoded test words. Penzance-TPC takes the one of next smallest
metric, which makes Mc - Md the smallest positive gap and needs no distance
between candidates.

Alpha, beta and gamma are set per half-iteration. The reset values are given
in the interface document, section 4, and are the values at which the model
meets its accuracy target.

5 Half-iteration engine
=======================

5.1 Interface
-------------

An engine (``pz_hi_engine``) takes one beat per cycle (``eng_req_t``) and
gives one beat per cycle (``eng_rsp_t``). A line arrives as B consecutive
beats, the first marked ``sol`` and the last ``eol``, with its context
(``eng_ctx_t``: code, shortening, B, void flag, pattern count, rule, alpha,
beta, gamma and the owning block's sequence number) on every beat. Lines may
follow each other with no gap, which is one line per cycle when B = 1, and
may change B, code or context from one line to the next.

Output beat b of a line leaves exactly L_ENG cycles after input beat b, with
L_ENG = B_MAX + 28. The latency does not depend on data, pattern count, rule,
B or the code's t. Each output beat carries R unchanged, W, the decisions D and the soft
value of every position (section 4, step 11) in ``soft_value``, lane i at
bits 7i + 6 to 7i. Every engine forms the soft value in the same cycle as D.
Only the link build uses it, from E8 (section 6.1).

5.2 Pipeline
------------

The engine is a streaming pipeline built from three units.

* ``pz_lrp_sel`` reduces each beat to its four smallest (mag, position)
  pairs and merges the beat results of a line, with a fixed depth.
* ``pz_tp_dec`` decodes all P patterns of a line in parallel and returns one
  ``cand_t`` per pattern.
* ``pz_rel`` picks Cd and, for the streamed beats of the line, computes F, W,
  D and the soft value.

R' and mag of every position are held in a line buffer from input to output.
No stage holds more than one 32-bit add at 480 MHz on the slow corner.

Every line is timed from its sol beat as though it had B_MAX beats. The
line's results wait B_MAX - B cycles after its last beat in an alignment
stage, so the decision of every line reaches ``pz_rel`` in the cycle that its
sol beat does. The stages are listed below. A beat stage is given as the age
of the beat, the cycles since it was presented at the input. A line stage is
given from the cycle s0 of the sol beat or the cycle e of the eol beat at
the input.

======================  ===========================================================
Cycle                   Stage
======================  ===========================================================
age 1                   input register
age 2                   alpha*W rounded, shortened lanes of the beat
age 3                   R', y and mag, written to the line buffer, or the input D
                        as y on a bypass line (section 18.4)
age 6                   line scan: framing, S1 and S3 of every code, parity,
                        ``pz_lrp_sel`` input
e + 10                  LRP set and line record meet, alignment starts
s0 + B_MAX + 10         ``pz_tp_dec`` input
s0 + B_MAX + 18         mags of the line read from the buffer into ``pz_tp_dec``
s0 + B_MAX + 20         candidates enter ``pz_rel``
s0 + B_MAX + 21 to 26   Cd, differing candidates, competitor metrics, F per entry
age L_ENG - 2           decision meets the beat, F and Cd of every lane, and
                        whether F is a measured gap, or a bypass beat leaves the
                        line buffer
age L_ENG - 1           W, D and the soft value, or the bypass register
age L_ENG               output register
======================  ===========================================================

Ages 4 and 5 are spare, so the pipeline has three cycles of margin within
L_ENG.

A lane's F is a measured gap when one of the line's reliability entries is
on at its position. The lane lookup of age L_ENG - 2 already finds this, and
the flag is registered with F. In age L_ENG - 1 the soft value is either the
signed F or the sum of R' and the signed F saturated to -63 to 63, formed in
parallel with W by an 8-bit add. It adds no cycle to L_ENG. Shortened lanes
and every lane of a void line give +63.

5.3 Build sizes
---------------

The stage ages above hold at every N_MAX, because the line stages move with
B_MAX and L_ENG together. What grows with N_MAX is listed below for the two
builds and for the smallest size (N_MAX = 32), at which the engine is proved.

==================================  ==========  ==========  ==========
Quantity                            N_MAX = 32  Link        Terminal
==================================  ==========  ==========  ==========
L_ENG                               29          32          36
line buffer, ages 3 to L_ENG - 2    25 beats    28 beats    32 beats
alignment stages, B_MAX - 1         0           3           7
line syndromes S1 and S3            m = 5       m = 5 to 7  m = 5 to 8
mags handed to ``pz_tp_dec``        32          128         256
field tables (section 17.4)         m = 5       m = 5 to 7  m = 5 to 8
==================================  ==========  ==========  ==========

At N_MAX = 32 every line has B_MAX beats, so no line waits for alignment and
a single register takes the place of the alignment stage. The pattern decoder
then has no beat to select for a correction.

A position is 8 bits in both builds, so the selector keys and the
reliability entries are the same width.

The pattern decoder takes ten cycles in both builds and for every code of
either t, with the stages listed below. Each table lookup and each field
multiply has a stage of its own, because a 256-entry table takes most of a
cycle. The H1 and H3 columns of the LRPs are registered before any pattern
syndrome is formed, because the beat-plus-offset add in front of the column
tables leaves no room for the XOR. The engine hands the line's mags to the
decoder from its line buffer eight cycles after the line, when stage 9
needs them, so the decoder holds no copy of the line.

=====  ================================================================
Stage  Work
=====  ================================================================
1      code positions of the LRPs (beat part plus grid offset) and their
       H1 and H3 columns
2      pattern S1, S3 and parity
3      locator: inverse cube of S1
4      locator: c = S3*S1^-3 + 1
5      locator: root z of z^2 + z = c and the trace-1 flag
6      locator: X1 = S1*z and X2 = X1 + S1, case of the table of
       section 17.3
7      locator: located positions of both slots
8      locator: slot order and the shortening check
9      flip folding of each correction, grid position and lane of each
       correction
10     beat of each correction, metric, with the fields of a rejected
       pattern cleared
=====  ================================================================

A t = 1 line takes the same stages with z forced to 0, so its single
correction comes from S1 alone, as in step 5 of section 4.

5.4 Abort
---------

The engine has an abort input with a sequence number. In the cycle it is
asserted, every beat in the engine whose ``seq`` matches, and a beat of that
sequence presented in the same cycle, is dropped. A dropped line gives no
further output beats. Lines of other blocks in the pipeline are not touched
and leave at their normal time. A beat that is in the output register in the
abort cycle has already left the engine and is delivered.

An aborted block therefore leaves the engine as a run of output beats that
ends with the beat of the abort cycle, and no beat of it follows that cycle.
When the abort comes in the cycle of the block's first output beat, that
beat is the only one. The sequencer raises the transpose write
start-of-block with every first output beat that the engine delivers, and
drops it only for a block aborted in an earlier cycle, which gives no
output beat at all.

A sol that arrives while a line is still open at the engine input ends that
line, which is dropped like an aborted one. Beats that follow no sol are
dropped too.

5.5 Selector proof
------------------

The selector is proved stage by stage at N_MAX = 256, so that keys carry
every beat index of either build. All 32 lanes, their magnitudes at the full
6 bits and their exclusion flags are free. A key is the triple (excluded,
mag, position), and the four smallest keys are the result, which puts
excluded positions last and sends a tie to the lower position.

Each stage is checked against a reference of its own. A probe, free in every
cycle, picks one input key of the stage, and the reference counts the input
keys below it. A probe of rank r below 4 must appear as entry r of the
stage's list one cycle later. Positions are distinct, so the ranks are a
permutation and the four entries are fixed by the four probes of rank 0
to 3. The proofs are listed below.

============  ===================================  ======  =====  ========  ========
Task          Stage and input                      Mode    Depth  Wall      CPU
============  ===================================  ======  =====  ========  ========
group         group sort, from the unit's input    bmc     2      21 s      8 s
merge         both merges, from free group lists   bmc     3      120 s     50 s
accumulate    line accumulator, from free beat     prove   3      43 s      14 s
              lists
framing       line framing and result timing       prove   6      21 s      10 s
============  ===================================  ======  =====  ========  ========

Every task uses the smtbmc engine, with the Bitwuzla solver for merge,
which it closes in about a sixth of the time of Yices, and Yices for the
others. The times above were taken before merge moved to Bitwuzla.

The group and merge registers load from the stage before in every cycle and
feed nothing back. The lists checked in a cycle therefore depend only on the
inputs of the one or two cycles before it, and every such input sequence is
reached from reset within the depth, so these bounded runs cover every
cycle. The accumulator holds state across the beats of a line and is proved
by k-induction.

The stage contracts are as follows. A group list is ascending and holds
keys of its own group and beat. A merged list is ascending and holds keys of
its own half or beat. The accumulator's list is ascending while a line is
open and holds only the beats that the line has already delivered.

The stages compose by the rule that the four smallest keys of a union of
disjoint sets are the four smallest of the union of each set's four
smallest. The group proof gives the four smallest of each group of eight.
The two merges give those of each half and of the beat, because groups and
halves hold distinct positions. The accumulator gives those of the beats
delivered so far, because beats hold distinct positions, and takes a sol
beat's list alone. The framing proof shows that the result leaves exactly
LRP_LAT cycles after the eol beat, with the stage 3 framing that the
accumulator proof assumes. Together they give the four smallest keys of the
whole line, with ties to the lowest index.

The times were measured by running the .sby as ``make formal`` does, under
the conditions that section 7.4 gives.

6 Link build
============

6.1 Datapath
------------

The link build decodes four iterations with eight chained engines E1 to E8.
Odd engines decode rows and even engines decode columns. Engine Ek uses
alpha, beta and gamma of half-iteration k from the block's own
configuration. Transpose memory Tk, between Ek and Ek+1, holds R and Wk of
every grid position, so R travels with W. E8 gives the final decisions to the
output stage, whose output transpose turns them back to row order.

6.2 Stage schedule
------------------

Every stage starts a block a fixed number of cycles after the previous stage
started it. With input ready held high and blocks back to back, every engine
is busy every cycle, so no block may reach a stage earlier relative to its
input than the block before it. The offsets are therefore build constants,
sized for the largest block.

For a block whose first beat is accepted at cycle t0:

* The combining store (section 16) receives beat q from the formatter at
  t0 + L_FMT + q, with L_FMT = 2.
* E1 receives beat q at t0 + L_FMT + L_COMB + q, for every block whether
  it is combined or not.
* Ek receives its first beat at
  s_k = t0 + L_FMT + L_COMB + (k-1)*(L_ENG + L_TP).
* Ek gives beat q at s_k + L_ENG + q, and Tk writes it.
* Tk gives read beat q at s_k + L_ENG + L_TP + q = s_(k+1) + q.
* The output transpose starts its read at s_8 + L_ENG + L_TP.
* The first m_axis beat is due L_OUT cycles after that read starts
  (section 8.5).

The natural latency, from the first accepted input beat to the first output
beat with the sink ready, is therefore the same for every code:

  L_LINK = L_FMT + L_COMB + 8*L_ENG + 8*L_TP + L_OUT
         = 2 + 10 + 8*32 + 8*520 + 194 = 4,622 cycles at N_MAX = 128.

This meets the requirement of at most 5,000 cycles for (128,120) at four
iterations with 378 cycles of margin. L_OUT must cover more than the first
beat. The reader delivers one row word per cycle, and rows whose
information bits fill only part of their words give fewer than one packed
beat per read. Every beat j of a frame must still be packed by due + j. At
N_MAX = 128 the worst case is the (128,120) column code with s1 = 1 and the
(128,113) row code with s2 = 31, whose packing lead is 184 cycles, and
L_OUT = 194 adds the read, the release and eight cycles of margin
(section 8.5).

A link top built at a smaller N_MAX takes every term of the formula from its
own size, with L_COMB = B_MAX + 6, L_ENG = B_MAX + 28, L_TP = T_MAX + 8 and
L_OUT from section 8.5. The terms of each size are given below. L_LINK moves
with any change of L_OUT in section 8.5. P_MAX is 1,024 at every size, and
TOTAL, LATENCY and ACTIVE_TOTAL reset to the size's own L_LINK.

=====  =====  ======  =====  =====  =====  ======
N_MAX  B_MAX  L_COMB  L_ENG  L_TP   L_OUT  L_LINK
=====  =====  ======  =====  =====  =====  ======
32     1      7       29     40     41     602
64     2      8       30     136    96     1,434
128    4      10      32     520    194    4,622
=====  =====  ======  =====  =====  =====  ======

L_ENG reaches the smallest block time of 32 cycles at N_MAX = 128, so Ek can
start the next block before the first output beat of the block before. The
stage framing therefore keeps the first output beat, and the write shape
and sequence number that go with it, of up to two blocks. Two suffice for
every L_ENG below 64 cycles, which the stage checks at elaboration.

6.3 Descriptors and configuration snapshot
------------------------------------------

The sequencer (``pz_iter_seq``) gives every block a sequence number at its
start-of-block. When a block's input completes, it stores a descriptor
(``blk_desc_t``: sequence number, start cycle, configuration snapshot,
combining field and tag). The combining field (keep and outcome, section
16.4) is the combining store's ``cur_comb`` in the cycle of the block's
T-th beat. Aborted blocks get no descriptor, so only complete blocks, each at
least 32 cycles long, occupy the store. The store holds
ceil((L_LINK + P_MAX)/32) + 1 descriptors or more, which is 178 at
N_MAX = 128. Every later stage reads the descriptor at its own start and
runs the block with that snapshot, so back-to-back blocks can differ in any
field.

Each of E2 to E8 and the output stage has a holder for the next block it
runs, and loads that holder from the store's single port after it fires the
block before. The holder of Ek fires a block at s_k - 1 and the output
holder at s_8 + L_ENG - 1, and that firing is the only deadline of each.
A write of a completed block takes the port first. Among the readers the
lowest stage goes first, so every holder stays at or ahead of the output
holder. A read granted in cycle g fills the holder in cycle g + 2.

The read bound follows from these rules and does not depend on L_ENG.

* A holder asks from the cycle after it fires, or from the cycle after its
  next entry is written if that is later, and fires that entry at least 31
  cycles after it first asks. Blocks start at least 32 cycles apart, and a
  descriptor is written T cycles after its block's start, which is at
  least L_FMT + L_COMB + L_ENG + 7 cycles (45 at N_MAX = 32) before the
  holder of E2 fires it.
* A request that is not granted has lost the port to a write or to another
  reader. Writes are at least 32 cycles apart. A reader granted in cycle g
  asks again only after its holder fires, at least 24 cycles later, as long
  as every wait is at most eight cycles. By induction over the requests,
  each of the seven other readers and the write can pass a request at most
  once, so every request is granted within eight cycles.
* Every holder, the output holder included, is therefore full at least 21
  cycles before it fires, at every N_MAX.

The store asserts the eight-cycle wait (``a_wait_bound``) and the sequencer
asserts that the output holder fires each block L_ENG cycles after E8 fires
it (``a_out_held``).

6.4 Latency proof
-----------------

The property is that the first beat of every complete block is released
into the output FIFO in cycle due - 1, and beat j of its frame in cycle
due + j - 1, unless the frame has been cut (section 8.6). Here
due = t0 + L, with L = L_LINK or L_TERM (section 13.3), or L_TOTAL in
constant-delay mode. With the FIFO empty, the first beat is therefore valid
on ``m_axis`` exactly at due.

The tops are too large for one proof, so the property is proved in parts
and composed from the named constants of sections 6.2 and 13.2. For a link
block that starts at t0, the parts below carry the block from its first
input beat to its first output beat.

1. The latency controller gives the block due = t0 + L in its start cycle.
2. The block's descriptor and due cycle are written into the store in the
   cycle after its last input beat. Every store reader takes each complete
   block once, in order, with the fields that were written for it, before
   the cycle in which its holder fires, and skips only aborted blocks.
3. The holder of stage k fires for the block it holds in cycle s_k - 1,
   so Ek takes the block's first beat at s_k. Stage 1's holder is loaded
   from the block's start delayed by L_COMB, and later holders from the
   store. The read of T(k-1) starts RD_LAT cycles before that beat, for
   the block whose first write was L_ENG cycles after its first beat at
   stage k - 1. The output stage gets the descriptor and due at
   s_8 + L_ENG.
4. An engine gives every beat it keeps exactly L_ENG cycles after it
   entered, whatever its data, and drops the beats of an aborted block.
5. A transpose gives read beat q exactly RD_LAT + q cycles after its read
   start (section 15.5), with RD_LAT = B_MAX + 4 (section 7.1).
6. The reader starts a block L_TP cycles after its first E8 beat, at d + L_TP.
   Beat j of the frame leaves the packer by d + L_TP + LEAD + j, where LEAD
   is the packing lead measured from the read start. Since due =
   d + L_TP + L_OUT, beat j is packed by due + j - 2 whenever
   L_OUT >= LEAD + 2.
7. The release buffer and block queue hold their entries in RAM (section
   8.7). An entry pushed into either queue reaches its head in order, and
   the head is valid in every cycle in which the queue holds an entry, so a
   beat packed by due + j - 2 is at the buffer head at due + j - 1.
8. The release buffer starts each queued block in cycle due - 1 and then
   moves one beat per cycle, pushing each beat unless the frame is cut,
   whatever the sink does.

A terminal block takes the same path with the terminal constants. Part 1
gives due seven cycles after the start (section 15.3). In place of parts 2
and 3, pass p of the block enters the engine at
S_p = t0 + L_FMT + L_COMB + p*K*T,
each pass K*T cycles after the one before, and the descriptor and due
leave with the first output beat of the last pass, at S_(2I-1) + L_ENG.
Parts 4 and 5 hold with the terminal transpose's RD_LAT, and parts 6 to 8
with L_OUT_T. L_TERM of section 13.3 is the sum of these steps.

Each part is a run in ``formal/latency`` that ``make formal`` runs. The
runs are listed below. A run in mode prove is a k-induction that holds for
any number of blocks. A run in mode bmc holds up to its depth, in cycles
from reset.

===============  ====  ===============================  ===============  =====  =====  ================================
Run              Part  Unit and size                    Engine           Mode   Depth  Held fixed or narrowed
===============  ====  ===============================  ===============  =====  =====  ================================
lat_seq          1, 3  ``pz_iter_seq`` with             smtbmc,          prove  11     tag and fields the schedule does
                       ``pz_lat_ctrl``, N_MAX = 32      bitwuzla                       not read, store of 8 entries
lat_store        2     ``pz_iter_seq``, N_MAX = 32,     smtbmc,          prove  2      two stages, tag of 4 bits,
                       two stages, store of 3 entries   bitwuzla                       codes and shortenings, other
                       in flops                                                        fields zero
lat_engine       4     ``pz_hi_engine``, N_MAX = 32,    smtbmc, yices    prove  31     reset after the first cycle
                       lines of 32-by-32 codes
lat_pack         6     ``pz_out_reader`` and            abc bmc3         bmc    130    two blocks, data zero
                       ``pz_out_pack``, N_MAX = 32
lat_release_ram  7     ``pz_fifo``, tasks buffer and    smtbmc,          prove  2      pushes, pops and data free, no
                       queue, 34 and 124 bits, 12       bitwuzla                       push when full, no pop when
                       entries in RAM                                                  empty
lat_release_ram  7, 8  ``pz_out_release``, task         smtbmc,          bmc    18     frames of 1 or 2 beats due 2
                       release, 12 beats and 12         bitwuzla                       cycles apart, queued 8 to 23
                       blocks in RAM                                                   ahead, status and tag zero
lat_release_ram  7, 8  as above, task reach             smtbmc,          cover  31     as release, sink always ready
                                                        bitwuzla
lat_release      8     ``pz_out_release``, 8 beats and  smtbmc, yices    prove  8      packer contract at the buffer
                       2 blocks in flops
lat_due          1     ``pz_lat_ctrl``, terminal build  smtbmc,          prove  10     none
                                                        bitwuzla
lat_pass         T     ``pz_term_seq``, N_MAX = 32,     smtbmc,          prove  3      no abort, tag, due and combining
                       ITER_MAX = 8                     bitwuzla                       fields zero
lat_comb         C     ``pz_comb``, N_MAX = 32,         smtbmc,          prove  10     none
                       2 buffers in flops               bitwuzla
===============  ====  ===============================  ===============  =====  =====  ================================

Part 5 is the transpose memory's own proof (section 7.4), and T in the
table is the terminal pass schedule. Part C is the combining store between
the formatter and E1 (or pass 0), which gives every formatter beat and
abort on exactly L_COMB cycles later. Parts 3 and T take that delay for
stage 1's holder, E1's abort and the engine side of every pass, and their
harnesses give the sequencers the formatter's abort L_COMB cycles late.
Every harness takes L_ENG, L_COMB, L_TP, RD_LAT, L_OUT and the natural
latency of its size from the package, and every harness that sets codes
leaves t free beside the shortening. Reset is held high after the first
cycle in every run. The times of every run are printed by ``make formal``.

The runs were last made on the present design one at a time, each on one
core of a shared machine, at L_ENG = 29. The table below gives each result,
the length at which each induction closed (a shorter one fails) and the
processor time of the run and its solvers.

=======================  ======  ==========================  ========
Run                      Result  Induction closes, or bound  CPU time
=======================  ======  ==========================  ========
lat_seq                  pass    3 steps                     14 s
lat_store                pass    2 steps                     60 s
lat_engine               pass    30 steps                    21 s
lat_pack                 pass    130 cycles                  136 s
lat_release_ram_buffer   pass    2 steps                     25 s
lat_release_ram_queue    pass    2 steps                     79 s
lat_release_ram_release  pass    18 cycles                   74 s
lat_release_ram_reach    pass    covered by cycle 30         61 s
lat_release              pass    3 steps                     17 s
lat_due                  pass    8 steps                     6 s
lat_pass                 pass    3 steps                     147 s
lat_comb                 pass    8 steps                     7 s
=======================  ======  ==========================  ========

The engine is proved at N_MAX = 32 (L_ENG = 29), where every line is one
beat. Its R, W, D, t, shortening, void and bypass bits, pattern count, rule
and half-iteration parameters are free. The expected beats are a delay line
of L_ENG stages, and the induction closes at 30 steps, one past L_ENG.
Every beat must leave with its own R, and a bypass beat with its own D and
the W and soft value of its fixed lanes (section 18.4). W, D and the soft
value that ``pz_rel`` forms for a decoded beat are cut to free values, which
the properties read only on bypass beats. In the lat_release
run, frames hold up to 22 beats, the longest at 32-by-32 codes, their due
cycles are at least 32 cycles apart and the blocks are queued 8 to 2,048
cycles ahead. The sink's full
and pop are free in every cycle, so every stall and every cut is covered.

The inductive runs of the store, the RAM queues and the pass schedule hold
invariants beside their properties. Each invariant is asserted, so it is
proved with the property, and none is assumed.

* lat_store. One block, picked freely at its start, is followed through
  the descriptor store of a sequencer built with two stages, whose two
  readers fill E2's holder and the output holder. Block starts, ends and
  aborts are free, as the formatter gives them. Each reader must load the
  block once, before its holder fires, with the fields written for it, and
  each holder must fire it exactly at its offset and never fire an aborted
  block. The invariants tie the open entry to the open block, the store's
  occupancy to the blocks in flight (in start order, at least 32 cycles
  apart, the newest being the last written), each reader's position,
  holder and wait for the port to the others, and the picked block to its
  place. The run closes at depth 2, so it holds for any number of blocks.
  On the present design (L_ENG = 29, the output holder's deadline its own
  firing and the store read lowest reader first) the same harness closes
  at three stages with five entries in 499 s of CPU, which is too long
  for ``make formal``. At four stages with seven entries its induction had
  not closed after 41 minutes of CPU, where it closed in about 1,090 s
  before the output holder's deadline moved. The harness was not closed at
  eight stages.
* lat_release_ram. The buffer and queue tasks take ``pz_fifo`` alone at
  the widths of the beat buffer (34 bits) and of the block queue (124
  bits, with its head register), 12 entries deep, so that pairs pass
  through the RAM wrapper and the 64x256 macro model. Pushes, pops and data
  are free, except that nothing is pushed into a full queue or popped from
  an empty one. The full flag follows the count, the head is valid in
  every cycle in which an entry is held, and a freely chosen entry reaches
  the head in order with the data it was pushed with, for any number of
  entries, so for pairs written to and read back from the RAM any number
  of times. The invariants tie each slot of the input end, the RAM, the
  pair being read and the output end to its place from the head, the RAM
  pointers to the pair count, and the macro port to the slot it serves.
  The release task runs the whole unit with both queues in RAM to 18
  cycles, with frames of one or two beats due two cycles apart and queued
  8 to 23 cycles ahead, and with the sink free. Within the bound two frames
  leave end to end (cycle 12), and the block queue and the beat buffer
  each read a pair back from RAM (cycles 15 and 17). The reach task, with
  the sink always ready, covers a beat read back from the buffer's RAM
  leaving in cycle 23 and a block read back from the queue's RAM starting
  in cycle 30, and every property is checked on those traces. Part 8 at
  the builds' frame lengths and due spacing is the lat_release run, whose
  flop queues give the release the same ports.
* lat_pass. The run is a k-induction of depth 3 at ITER_MAX = 8, as the
  terminal build is built. It holds for any number of blocks, every I from
  1 to 8, any shortening and commits that wait for the drain, with block
  starts free at every open slot. The harness counts down, for each block
  in flight, the cycles to its next pass and to its descriptor. The
  invariants state that the slot bitmap holds exactly the passes still to
  run of every block in flight, K slots apart, each slot owned by that
  block's entry, that each entry holds its block's next pass, that passes
  in the L_COMB delay and busy holders sit at the stage or count of their
  age with at most one holder busy, that blocks in flight wait for
  distinct cycles, are at most the last three started and started at least
  T cycles apart, and that a slot opens only when its slots are free or no
  block is in flight. Aborts are left out, and the tag, due cycle and
  combining fields are zero, since the schedule does not read them. The
  check result input of early termination is tied low (section 18.8).
* lat_pack. Two blocks of any shortening arrive in the first or second
  cycle and 32 or 33 cycles later, each in either slot phase, which covers
  both frames end to end (the second frame's last beat is due by cycle
  128). The row and column codes of each block are (32,26) or (32,21),
  free. The smallest LEAD that holds is 32 cycles, as the run fails with
  LEAD = 31 (at cycle 74). The first bank read comes one cycle after the
  read start, so this is the lead of 31 that section 8.5 gives at
  N_MAX = 32, and L_OUT = 41 at that size meets L_OUT >= LEAD + 2 = 34.
  The harness reads L_OUT from the package and stops at elaboration if it
  falls below LEAD + 2.

Each of these runs was seen to fail on faults planted in a copy of its unit.
The store run fails on an inverted tag at the open entry, a stage holder
loaded to fire one cycle late, a store read granted in the cycle of a write
and pointers that wrap one entry early. The RAM queue tasks fail on a read
pointer that skips a pair and on a pair whose later entry is replaced by the
earlier one, and the release task on a due compare one cycle early (cycle
8). The pass run fails on a pass chosen one cycle early, a holder that fires
one cycle late, the slots of passes 2 and later moved by one, and pass 0
carrying the next block's sequence number. At L_ENG = 29, the engine run
fails (at cycle 30) when its harness expects every beat one cycle early, and
also (at cycle 30) when the bypass beats leave the line buffer one stage
early, so that they reach the output at L_ENG - 1, and
the induction of lat_seq fails when its harness expects the output holder to
fire one cycle early.

The following parts are therefore checked in full in simulation only:

* Part 2 with more than two readers on the store port, where a stage
  holder can wait behind up to seven other readers.
* Part 6 at codes larger than 32 by 32. The largest packing leads are
  measured for every code pair and shortening in section 8.5.
* Part 8 on RAM queues at the builds' frame lengths and due spacing, which
  follows from lat_release and the queues' ports, and beyond 18 cycles at
  the narrowed timing.
* The terminal pass schedule around an aborted block, and the fields and
  due cycle of the terminal descriptor, which the lat_pass run does not
  follow.

Each property also runs as concurrent assertions in the top-level tests of
both builds, in the checkers below, which are bound into the units. The
engine's copy sits in its own assertion section.

======================  =======================  =====================================
Checker                 Bound into               Property
======================  =======================  =====================================
``pz_lat_top_chk``      both tops                due cycle of every start, and release
                                                 of every complete block at t0 + L - 1,
                                                 with L from the formulas of sections 6.2
                                                 and 13.3, or L_TOTAL
``pz_lat_seq_chk``      ``pz_iter_seq``          every stage takes each complete block's
                                                 beats from s_k with the snapshot stored
                                                 at its start, the whole descriptor and
                                                 due leave at s_8 + L_ENG
``pz_lat_release_chk``  ``pz_out_release``       beat j packed by due + j - 2, buffer head
                                                 valid when released, start at due - 1,
                                                 one beat per cycle, pushed unless cut
``pz_lat_pass_chk``     ``pz_term_seq``          pass p at t0 + L_FMT + L_COMB + p*K*T,
                                                 none missed, descriptor at
                                                 S_(2I-1) + L_ENG
``pz_hi_engine``        its assertion section    every beat leaves at exactly L_ENG
======================  =======================  =====================================

7 Transpose memory
==================

7.1 Organization
----------------

A transpose memory (``pz_tmem``) is written along one axis of the block and
read along the other, 32 positions per cycle each way. It is one circular
buffer of 32 single-port SRAM banks behind the RAM wrapper
(``pz_ram_sp``). A memory word holds two symbols of write lines 2p and 2p+1
at the same position x. A symbol is R and W (11 bits) in the link build,
so a word is 22 bits. The terminal build adds the decision D (12 bits, a
word of 24 bits, section 18.3).

* **Time division.** Banks are written on even cycles and read on odd
  cycles, so a write and a read never meet on a bank. Each access moves
  64 symbols, which is 32 per cycle each way.
* **Bank map.** Word (p, x) lives in bank (x + 2p) mod 32. A write of pair
  p covers 32 consecutive positions and so 32 distinct banks. A read of
  read lines x and x+1 (x even) over the 16 pairs of one read beat also
  covers 32 distinct banks.
* **Write staging** holds the beats of write line 2p until line 2p+1
  arrives. Pair-beat k = p*Bw + b of a block is written at the first even
  cycle at or after w0 + 2k + B_MAX + 2, where w0 is the cycle of the
  block's first write beat. At most B_MAX/2 pair-beats wait when another
  arrives, so the staging queue holds B_MAX/2 + 1 of them.
* **Time-based allocation.** A slot counter steps once per write cycle,
  modulo DEPTH, and every bank writes that address in its write cycle. A
  block's words therefore sit at addresses that follow from its start cycle,
  and an aborted block or an idle gap needs no bookkeeping. The reader finds
  a block's base by counting back from the current slot, because 2^24 is not
  a multiple of 2*DEPTH and ``now`` alone cannot give the address.
* **Reads** take the pair (x, x+1) beat b' on an odd cycle, return line x
  over its B beats and then line x+1 from the reorder buffer. Every block is
  read at the lead that the largest B needs, so any block size can follow
  any other.

The memory has no orientation of its own. The writer gives a block's shape
at its start-of-block (beats per write line Bw, beats per read line Br'),
and the reader gives the same shape again with the read start. A block
written as rows is read as columns and the reverse, so the terminal build
alternates row-written and column-written blocks on its one memory.

Read beat q' of a block leaves exactly RD_LAT + q' cycles after its read
start. The data of the first access reaches the reorder buffer three or four
cycles after the start, access b' of a pair comes 2b' cycles after the
first, and beat b' of line x is due at RD_LAT + b', so the read lead must be
at least B_MAX + 4. Both builds read at RD_LAT = B_MAX + 4. RD_LAT and DEPTH
are parameters of the unit, which each top derives from its own N_MAX
(section 7.2). The values of the shipped builds are listed below.

========  =====  ======  =====
Build     B_MAX  RD_LAT  DEPTH
========  =====  ======  =====
link      4      8       576
terminal  8      12      3,072
========  =====  ======  =====

The memory does not depend on the write-to-read delay. With d the number of
cycles from the block's first write beat (``rd_w0``) to its read start, a
read is correct whenever

  T - 2*(Bw + Br') + B_MAX + 4 <= d < 2*DEPTH - T + 2*(Bw + Br') + B_MAX - 3.

The lower bound places every access after the write of its words, and the
upper bound (section 7.2) before their overwrite. The link build reads at
d = L_TP - RD_LAT = T_MAX, and the terminal build at d = K*T - L_ENG - RD_LAT,
which is longer than the smallest delay for every T and every shape, by at
least 8 cycles at N_MAX = 256 (T = 32) and more at the smaller sizes. Any d in the range
serves, so a read later than the smallest lead is correct.

7.2 Capacity
------------

A word written at cycle w is overwritten at w + 2*DEPTH, when the slot
counter returns to its address. The upper bound of section 7.1 keeps the
last access of a block ahead of the overwrite of the first word it reads.
The sizes that follow from it are given below, at the largest block of each
build and its delay d.

========================================  ==========  ==============
Quantity                                  Link        Terminal
========================================  ==========  ==============
largest T, with Bw = Br' = B_MAX          512         2,048
delay d at that T                         512         4,048
smallest DEPTH by the bound of 7.1        504         3,030
DEPTH                                     576         3,072
memories                                  7           1
bits in all memories                      2,838,528   2,162,688
========================================  ==========  ==============

The link DEPTH is the smallest multiple of 64 words above
(L_TP + T_MAX)/2, which at N_MAX = 128 is 576, 72 words above the bound of
section 7.1. A link top of N_MAX = 32 or 64 therefore has DEPTH 64 or 192 and RD_LAT 5 or
6, and reads at d = L_TP - RD_LAT = 35 or 130. The terminal build's schedule
rule (section 13.7), that a pass is read back at most K*T - L_ENG + T cycles
after its first write, asks for more than 3,054 words. The terminal DEPTH is
the smallest multiple of 256 words above half that span, which is 3,072. The
address arithmetic needs no particular depth. A read address is the block's
base plus an offset below T_MAX/2 and wraps with one compare, which needs
only 2*DEPTH >= T_MAX + 2*B_MAX.

7.3 Abort
---------

The write staging keeps the sequence number of the block it frames
(``wr_seq``, taken with ``wr_sob``). In the cycle of a start-of-block the
framed block is the new one. An abort that names the framed block
(``abort_valid`` with ``abort_seq``) ends the framing after the beat of the
abort cycle, which is still taken because the engine delivers it (section
5.4). From then on the staging takes a beat only with a start-of-block, as
the engine does with sol. A beat that follows no start-of-block is dropped,
and it is never paired or queued. An abort that names any other block
changes nothing, so a pass of another block that is being written in the
terminal build is not touched.

Because the sequencer marks every first beat that the engine delivers
(section 5.4), a dropped beat points to a fault in the writer. The
staging's framing check (``a_beat_in_block``) reports it in simulation.

The beats of an aborted block that reach the memory are paired and written
like any others, each at the write slot that its own arrival cycle gives.
The pair-beats that it has queued are written in those slots, and the even
line that waits for a partner is left unused. The next block's
start-of-block restarts the line count at an even line, so its first line
is never paired with the aborted block's data.

No stale word can land on a live one. The write stream is one sequence in
time. A pair-beat is written at most B_MAX + 2 cycles after its odd-line beat
arrives, and the first pair-beat of the next block at least B_MAX + 2 cycles
after that block's first beat, which arrives after the aborted block's last.
Every word of the aborted block is therefore written before the first word
of the block that follows it, and two writes less than 2*DEPTH cycles apart
never share an address. A stale word overwrites only the word written
2*DEPTH cycles earlier, which section 7.2 has already read. The sequencer
never starts a read for an aborted block, so its words are never read.

The terminal build releases the later slots of an aborted block, and another
block's pass may then run in them. That pass writes at its own cycles, which
follow every write of the aborted block, so it owns its addresses alone.
The queued pair-beats of an aborted block are not discarded, because they
fill only its own write slots.

7.4 Proof
---------

The transpose memory is proved in two parts whose results compose through
the slot counter and the banks. Each part tracks one symbol, chosen freely,
and is proved by k-induction with invariants that tie the unit's state to
the harness. Symbols are one bit wide. The sizes are those of section 7.1
(DEPTH 576 and 3,072 with RD_LAT 8 and 12 at N_MAX = 128 and 256), and
DEPTH 34 with RD_LAT 5 at N_MAX = 32.

The write proof (``tmem_write``) takes the write staging alone, for every
shape Bw and Br' from 1 to B_MAX. Blocks arrive with their beats back to
back, and a gap or a start-of-block may cut a block at any beat. An abort
may name any sequence number in any cycle, and one that names the framed
block ends it after the beat of that cycle. Once a block has ended by its
last beat or by such an abort, beats without a start-of-block may follow.
These stray beats carry a one in every lane, and no slot may carry them.
Every other symbol is zero except the tracked one. The tracked symbol, at line L, beat b
and lane j of its block, belongs to pair p = floor(L/2) and position
x = 32b + j. It must be written in the write slot of pair-beat k = p*Bw + b
(section 7.1), in bank (x + 2p) mod 32 and in the half of line L, and no
slot may carry it at any other time or place. A symbol of an even line whose
block is cut before the odd line's beat b arrives must never be written.

The read proof (``tmem_read``) takes the read address generator, for every
shape and every read delay in the window of section 7.1. Access (x, b') must
come in an even cycle and address bank pair h with the word (p, x) for
p = 16b' + ((h - x/2) mod 16). That word was written by the slot of
pair-beat p*Bw + x/32, and the access must find it written and not yet
overwritten. The access's due offsets must put beat b' of lines x and x+1
at RD_LAT + q' cycles after the start. A free probe picks the bank pair
checked in each cycle. The data task adds the reorder buffer at
N_MAX = 32, with read starts at least one block time apart. One lane i of
the even or odd line of a free access is tracked. Half (i mod 2) of bank
(x + odd + 2*floor(i/2)) mod 32, as the banks return it two cycles later,
must leave as lane i of read beat q' exactly RD_LAT + q' cycles after the
start, with its beat index and framing. A read beat must be valid in
exactly the cycles that some block's window gives.

The parts compose as follows. The write proof places every symbol of a
paired block in its bank at the slot of its pair-beat. The slot counter
steps once per write slot, so a word is overwritten exactly 2*DEPTH cycles
after it is written, and a bank returns what the last write to an address
left there. The read proof reads each word at the address of its slot
within that time and hands its halves to the mapped lanes of the mapped
beats. Read beat q' lane i therefore carries the symbol of write line
32b' + i at position x, with x = floor(q'/Br') and b' = q' mod Br'. This
map is a bijection of the block's grid, so no symbol is lost or duplicated.
The two bank maps, (x + 2p) mod 32 over the 32 positions of a pair-beat and
banks 2h and 2h+1 over the 16 pairs of an access, are proved for every
shape at N_MAX = 128 and 256, so no access meets two words in one bank.

Three parts of the memory are in neither proof. They are the slot counter
and the bank port registers of ``pz_tmem``, the RAM wrapper, and the reorder
buffer at N_MAX = 128 and 256. The checker of section 7.5 covers them in
simulation, with the whole memory.

The runs are listed below, with the time of each task as measured by
running the .sby as ``make formal`` does. Every task uses the smtbmc engine
with the Bitwuzla solver.

==============  ======  ======  =====  ===============  ========  ========
Task            N_MAX   Mode    Depth  Engine           Wall      CPU
==============  ======  ======  =====  ===============  ========  ========
tmem_write      32      prove   2      smtbmc bitwuzla  13 s      4 s
tmem_write      128     prove   2      smtbmc bitwuzla  43 s      28 s
tmem_write      256     prove   2      smtbmc bitwuzla  181 s     172 s
tmem_read addr  32      prove   3      smtbmc bitwuzla  80 s      22 s
tmem_read addr  128     prove   3      smtbmc bitwuzla  286 s     126 s
tmem_read addr  256     prove   3      smtbmc bitwuzla  365 s     237 s
tmem_read data  32      prove   8      smtbmc bitwuzla  258 s     70 s
==============  ======  ======  =====  ===============  ========  ========

The depths are those of the induction. The write and address tasks reach
their invariants in two and three steps. The data task has no invariant on
the reorder buffer, and its depth of 8 reaches past the longest stay of a
beat in the buffer (RD_LAT + B_MAX cycles).

All times, here and in section 5.5, were measured on a machine of 8 cores
shared with other work, with each task in a folder of its own as
``make formal`` runs it. The tmem_read tasks and those of section 5.5 ran
at a load average of about 50, one .sby at a time and its tasks in
parallel as sby starts them, so their wall times are several times those
of an idle machine. The tmem_write tasks ran on two cores beside
simulation jobs. The CPU column is the process time that sby reports for
the solvers.

7.5 Checker
-----------

Every property of the two proofs is also a concurrent assertion of the
checker ``pz_tmem_chk``, which is bound to every ``pz_tmem`` instance. It
runs in the transpose unit tests, the transpose flow test and the top-level
tests of both builds, in both simulators. The checker keeps every write beat
by its arrival cycle. It checks each read beat against the symbol that its
mapped place received, each write slot against the pair-beat due in it, and
each access against the bank map and the capacity. The selector's stage
properties and its whole-line result are likewise assertions of
``pz_lrp_sel_chk``, bound to every ``pz_lrp_sel`` in the selector, engine
and top-level tests.

8 Output stage
==============

The output stage is one unit sized by parameter for both builds. In the
terminal build the engine output of a block's last pass takes the place of
E8's output.

8.1 Final check
---------------

At E8's output the output stage checks every final column syndrome and
accumulates every row syndrome across the columns. A block passes when every
row and every column of the final decisions, with shortened positions as
zero, is a word of its code: S = 0 and Q = 0, and for a t = 2 code also
S3 = 0 (section 17.2). A t = 1 line is checked on S and Q alone, so a word
with S = 0, Q = 0 and S3 not 0 passes as a t = 1 row or column and fails as
a t = 2 one. The corrected-bit count is the number of unshortened grid
positions whose final decision differs from the sign of R. The pass flag,
the count and the tag are known before the output transpose is read.

Each grid row has its own accumulator of S, S3 and Q, 2m + 1 bits at the
largest m of the size (15 bits in the link build and 17 in the terminal
build). Each column beat of E8 updates the accumulators of its 32 rows with
S = S*a + d and S3 = S3*a^3 + d, so both syndromes are complete when the
last column, position n-1, arrives. A column is checked as its beats arrive, each beat
adding the lane weights a^(31-i) and a^(3(31-i)) of its set lanes to the
column syndromes shifted by a^32 and a^96. Both syndromes of a line are
accumulated whatever its t, and the t of the row and column codes selects
whether S3 takes part in the check. The check adds no cycle for t = 2 codes,
because S3 is formed beside S in the same pipeline stages.

The check also carries each block's combining fields, taken in the cycle of
its first E8 beat: the keep flag and the combining outcome of the
descriptor, and the buffer that ``pz_comb`` took for the block, if any
(``comb_taken`` and ``comb_index``). A block is kept when a buffer was taken
and the block failed. Its status word then has kept set and kept_index equal
to the buffer, and otherwise both are zero. The combining outcome is copied
into the status word unchanged. In the cycle of each check result the stage
hands ``pz_comb`` the pass, keep and taken flags and the buffer index, one
result per block in block order.

8.2 Output format
-----------------

Information bits (rows s1 to k1-1, positions s2 to k2-1) are packed in
row-major order, 32 per beat, bit 0 of ``m_axis_tdata`` first. The last beat
is zero-padded and carries ``tlast``. A block gives
ceil((k1-s1)*(k2-s2)/32) beats. The status word and the tag ride on the first
beat.

In the link build every information bit also leaves with its soft value,
the value that E8 forms beside its decision (section 4, step 11). Field i of
``m_axis_tsoft`` (bits 7i+6 to 7i) holds the soft value of
``m_axis_tdata`` bit i as 7-bit two's complement, from -63 to +63. The
fields travel in the same beat as their bits, under the same ``tvalid``,
``tready`` and ``tlast``, and the fields past the frame's last bit are zero.
The hard bit stays the decision, even where the soft value's sign opposes
it. The terminal build has no soft output (section 8.7).

8.3 Output transpose
--------------------

The output transpose turns E8's column beats back into rows. It is 16
single-port banks of DEPTH words behind the RAM wrapper. A word holds 16
grid rows at two adjacent columns, so every bit of a macro word is written
in the same cycle and no write mask is needed.

A position of the grid takes one bit, the decision D, when the output
stage's SOFT parameter is 0. When SOFT is 1 it takes eight bits, D in bit 0
and E8's soft value of the position in bits 1 to 7, so a word is 32 or 256
bits wide. The link build sets SOFT to 1 and the terminal build to 0. The
soft values move with their decisions through every step below, and with
SOFT at 0 no storage is built for them.

Word (p, g, h) holds the positions at columns 2p and 2p+1 of grid rows
32g + 16h to 32g + 16h + 15, with position 2i + e of the word taken from row
32g + 16h + i at column 2p + e. It lives in bank (p + 8h) mod 16 at address

  (base + floor(p/8)*Bc + g) mod DEPTH,

where base is the block's first address. The 16 words of pairs 8i to 8i+7
at one row group share an address, each in a bank of its own, so a block
uses 2*Br*Bc addresses of every bank, and the next block's base is the
address that follows them. Banks are written in even cycles and read in odd
cycles. A write of one column pair over one beat touches two banks, one for
each half, and a read of two rows over 32 columns touches every bank once.

The words of a column pair are formed as the beats of the odd column
arrive, one per cycle, and wait in a write queue for their bank cycle. At
most floor(Bc/2) + 1 pairs wait at once, and that many do when the first
beat of an odd column falls in an even cycle. The queue holds B_MAX/2 + 1
pairs rounded up to a power of two, and at least two, so that its pointers
never index past its end. That is 2 pairs at N_MAX = 32 and 64, 4 in the
link build and 8 in the terminal build. Every bank input is driven from a
flop, because the macro pins are heavy loads. A write is therefore set up in
the read cycle before its bank cycle, from the queue head, or from the pair
pushed in that cycle when the queue is empty.

The reader reads rows in pairs and issues each read a cycle before its bank
cycle. For beat b of a row pair in row group g, pairs 16b to 16b+7 sit at
base + 2b*Bc + g and pairs 16b+8 to 16b+15 at Bc above it. The reader
therefore hands over two addresses. Bank k takes the upper one when bit 3 of
k differs from h, and its word gives pair (k - 8h) mod 16 of the beat. The
address of beat 0 steps by one when the row pairs enter the next row group,
and each further beat adds 2*Bc. Both are prepared a cycle ahead, so a read
adds only Bc. The transpose returns the decisions of both rows and, with
SOFT at 1, their soft values in the same cycle.

DEPTH is the smallest power of two with

  16*DEPTH > L_TP + T_MAX - 4*B_MAX + 3,

so addresses wrap without a compare. Blocks use at most one address of every
bank per 16 cycles, because a block takes T/16 addresses and at least T
cycles. The first write of address i*Bc + g of a block comes with column
16i + 1, beat g, no earlier than 16*(i*Bc + g) - 14*Bc + 15 cycles after the
block's first beat. A word at address offset a of a block that starts in
cycle t0 is therefore not overwritten before
t0 + 16*(DEPTH + a) - 14*B_MAX + 15, where a >= 2b*Bc + g for a word of
beat b. With Bi row beats holding information, its last read comes at most
L_TP + T - 2*Bi + 2 + 2b cycles after t0 in the last row group
(g = Bc - 1), and 32*Bi cycles earlier for each row group above it. With
T <= T_MAX and Bc, Bi <= B_MAX the bound above keeps every read ahead of the
overwrite. The figures of each build are listed below.

========  =====  ============================  =====  ====  ==========  =========  ============
Build     B_MAX  L_TP + T_MAX - 4*B_MAX + 3    DEPTH  SOFT  Word bits   Bank bits  Macros
========  =====  ============================  =====  ====  ==========  =========  ============
link      4      1,019                         64     1     256         16,384     16 of 64x256
terminal  8      4,075                         256    0     32          8,192      16 of 256x32
========  =====  ============================  =====  ====  ==========  =========  ============

The wrapper places a bank of 64 words of 256 bits on one 64x256 macro, so
the link banks fill every bit of their 16 macros, as the terminal banks do.
The output stage hands the transpose a quarter of its macro threshold
(1,024 bits). Both builds are above the threshold either way, but an output
stage with N_MAX = 128 and SOFT at 0 has banks of 2,048 bits, which then
sit on two 64x21 macros each (1,975 square micrometres in all) rather than
in 32,768 registers.

8.4 Reader, release buffer and FIFO
-----------------------------------

The reader starts a block's reads in the first read cycle at or after
L_TP cycles after the block's first E8 beat. It reads only rows and beats
that hold information bits, so the longest wait for 32 of them is 32 read
cycles. Packed beats wait in a release buffer until the block's due cycle
(t0 + L_LINK, or t0 + L_TOTAL in constant-delay mode). From then they move
at one per cycle into the 64-entry output FIFO that feeds ``m_axis``. Only
the FIFO absorbs sink stalls, so the sink always has 64 beats of stall
allowance. The status word and tag of every frame in the FIFO wait in a
64-entry header queue beside it.

With soft output each bit's soft value moves with the bit. The reader
hands over the soft values of a word's lanes in the cycle of the word. The
packer moves each lane as one 8-bit field, the decision in bit 0 and the soft
value above it, through the same shifts, so a soft value lands in the beat
and lane of its bit. The release buffer and the FIFO hold a beat's soft
fields in the same entry as its bits. The FIFO keeps the framing bits of its
entries (first, last and truncated) in flops apart from the beats, which sit
in RAM in the link build.

The reader and the release buffer each hold their blocks in a queue whose
head is kept in a register, loaded as the head advances. The reader's start
compare and the release buffer's due compare are made a cycle ahead, between
that register and a register loaded with now + 3 (which holds now + 2 in the
cycle of the compare), so each is one subtract between flops. A head counts
as not due in its first cycle. No block is delayed by this, because a block
is queued at least L_TP cycles before its reads start and its due cycle,
blocks are due at least 32 cycles apart, and the reader is still busy in the
cycle after a start.

8.5 Output latency
------------------

Beat j of a frame is released in cycle due + j - 1, so it must have left the
packer by due + j - 2. The packing lead of a block is the largest difference,
over its beats, between the cycle in which beat j leaves the packer and the
cycle of the block's first bank read, less j. With G row beats holding
information, the first word of a row pair leaves the reader G + 3 cycles
after the pair's first read, the words of both rows follow at one per
cycle, and the packer adds two cycles (three for the spill of a last
word). Rows whose information bits fill only part of their words give fewer
than one beat per word, so the lead grows with the row count and with
partial words.

The least L_OUT is the largest packing lead plus three, one for the read
cycle of the first read and two for the release. Every size adds eight
cycles of margin to the largest lead plus two, so L_OUT is the largest lead
plus ten. The leads depend only on N_MAX, because the output stage is the
same unit in both builds, and are given for each size below.

=====  ========  =====================================  ====  ===========  =====
N_MAX  Build     Largest lead, at                       Lead  Least L_OUT  L_OUT
=====  ========  =====================================  ====  ===========  =====
32     link      (32,26) s1 = 0 by (32,26) s2 = 25      31    34           41
64     link      (64,57) s1 = 1 by (64,51) s2 = 31      86    89           96
128    link      (128,120) s1 = 1 by (128,113) s2 = 31  184   187          194
256    terminal  (256,247) s1 = 1 by (256,239) s2 = 31  390   393          400
=====  ========  =====================================  ====  ===========  =====

From N_MAX = 64 up, the worst case has the largest t = 1 column code with
one shortened row, so that the reads start at the top grid row, and the
largest t = 2 row code with 31 shortened positions, so that each row's
information bits spread over every word of the row. A t = 2 row holds m
fewer information bits than a t = 1 row of the same length and shortening,
so its words give fewer packed bits per read and the lead is larger than
with t = 1 rows. At N_MAX = 32 a row is one word, and the worst case is the
most shortened t = 1 row (s2 = 25), whose rows hold one information bit
each. Soft output adds no stage to the reader, the packer or the release,
so the leads and L_OUT are the same with it and without it.

The leads were measured by the testbench ``tb_out_lead``, which runs the
output stage at one N_MAX on every column code of either t, s1, row code of
either t and s2 of that size, back to back with the sink ready. That is
2,209, 24,025, 150,544 and 763,876 blocks at N_MAX = 32, 64, 128 and 256.
For every packed beat it takes the cycle in which the beat leaves the
packer, less the cycle of its block's first bank read and less j, and it
checks every beat against due + j - 2 at the L_OUT that it is given. The runs
at N_MAX = 32 and 64 are in ``make test`` (out_lead_32 and out_lead_64), at
the L_OUT of the table. The runs at 128 and 256 take about 3 and 52 minutes
and were made by hand. The run at 128 was made at the L_OUT of the table.
The run at 256 was made at L_OUT = 420, so its beats were checked against
that bound only, and its largest lead of 390 gives the table's L_OUT.
The package function ``out_lat`` holds the L_OUT column, and every top takes
the value of its own N_MAX.

8.6 Overrun
-----------

Beat i of a frame is released into the FIFO in cycle due + i - 1 and can
leave on ``m_axis`` from cycle due + i. A released beat finds the FIFO full
when the FIFO holds 64 beats, counting the one presented on ``m_axis``, and
no beat leaves in that cycle. The sink can therefore hold ``tready`` low for
63 consecutive cycles inside a frame without loss, and the 64th such cycle
cuts the frame.

When a released beat finds the FIFO full, the block is cut. Its remaining
beats are discarded and the overrun counter increments. If beats of the
block are already in the FIFO, the last of them is marked with ``tlast`` and
the truncated flag. If the cut falls on the block's first beat, the block is
dropped whole and no earlier beat is touched. Later blocks keep their slots.

A cut frame keeps the soft fields of the beats that it sends, and a dropped
frame loses them with its bits. The marked beat is always the FIFO's newest
entry, which a single-port RAM cannot rewrite in the cycle of the cut while
it also takes the beats of the sink. Its ``tlast`` and truncated bits are
therefore held in the FIFO's framing flops, and only its bits and soft fields
sit in RAM.

The release buffer reports the start of every frame whose status has kept
set, in the cycle in which the frame's first beat is released into the FIFO
or dropped. The report carries the buffer index and a dropped flag, which is
set when the cut falls on the first beat. ``pz_comb`` then frees the buffer,
because the host never learns its index (section 16.2).

8.7 Sizes
---------

A packed beat waits at most L_OUT + P_MAX cycles in the release buffer. In
the link build beats are packed at up to one per cycle, so the buffer holds
L_OUT + P_MAX + 64 beats. In the terminal build blocks take at least 2T
cycles each on average, in groups of up to K back to back, so beats arrive
at half a beat per cycle plus a burst of at most 2.5*T_MAX. A block waits in
the block queue from its final check to its due cycle, at most
L_TP + L_OUT + P_MAX cycles, and blocks are at least 32 cycles apart, or 64
on average in the terminal build. The reader queue holds the blocks of one
L_TP window. Every size is a parameter of ``pz_out_stage`` with the link
value at the stage's own N_MAX as its default, and the terminal top passes
the package's terminal sizes at its N_MAX. The sizes of each build are
listed below.

================  ==================================================  ======  ========
Store             Entries                                             Link    Terminal
================  ==================================================  ======  ========
release buffer    L_OUT + P_MAX + 64 (link),                          1,282   38,152
                  (L_OUT + P_MAX + 5*T_MAX)/2 + 64 (terminal)
block queue       (L_TP + L_OUT + P_MAX)/32 + 2 (link),               56      1,098
                  (L_TP + L_OUT + P_MAX + T_MAX)/64 + 4 (terminal)
reader queue      L_TP/32 + 2                                         18      66
header queue      64                                                  64      64
output FIFO       64                                                  64      64
================  ==================================================  ======  ========

A link top of smaller N_MAX takes the link rules with its own L_TP and L_OUT
(section 6.2), as listed below.

================  ==========  ==========  ===========
Store             N_MAX = 32  N_MAX = 64  N_MAX = 128
================  ==========  ==========  ===========
release buffer    1,129       1,184       1,282
block queue       36          41          56
reader queue      3           6           18
================  ==========  ==========  ===========

A store larger than 4,096 bits sits on macros behind the RAM wrapper, and
the output transpose takes macros above 1,024 bits (section 8.3). A queue in
RAM moves pairs of entries through the single port, with eight entries in
flops at each end. The wrapper takes 64-word macros for arrays of up to 64
words (64x21 for words narrower than 64 bits, 64x256 otherwise), 2,048-word
macros (2048x39) for arrays of more than 2,048 words, 256x256 macros for
arrays of more than 128 bits and 256 words, and 256x32 macros otherwise.
Where the last 256-bit column of a 256x256 array would hold 32 bits or
fewer, that column takes 256x32 macros.

The entry widths of each build are listed below. A link beat holds 32 bits,
224 bits of soft fields and the first and last flags. The output FIFO keeps
its three framing bits in flops and its beats in a queue of its own.

==================  ===============================  ===========  ==========
Store               Entry                            Link         Terminal
==================  ===============================  ===========  ==========
output transpose    bank word, 16 rows x 2 columns   256 bits     32 bits
release buffer      beat with first and last         258 bits     34 bits
output FIFO         beat, and framing in flops       256 + 3      32 + 3
==================  ===============================  ===========  ==========

The macros of the output stage are listed below.

==================  ===========================  ============================  ==============
Store               Array, link and terminal     Link                          Terminal
==================  ===========================  ============================  ==============
release buffer      pairs of 258 and 34 bits     6 of 256x256, 3 of 256x32     20 of 2048x39
block queue         pairs of 124 bits            1 of 64x256                   3 of 256x256
header queue        pairs of 100 bits            1 of 64x256                   1 of 64x256
reader queue        pairs of 68 and 70 bits      flops                         1 of 64x256
output FIFO         pairs of 256 and 32 bits     2 of 64x256                   flops
output transpose    16 banks of 256 and 32 bits  16 of 64x256                  16 of 256x32
==================  ===========================  ============================  ==============

With soft output the link build's release buffer holds 330,756 bits
(1,282 beats of 258 bits, on 417,792 bits of macros), the output FIFO
16,384 bits of beats and the output transpose 262,144 bits, against 43,588,
2,048 and 32,768 bits without it.

The terminal build has no soft output, and ``pz_term_top`` has no
``m_axis_tsoft`` port. Its release buffer holds the constant-delay pad of up
to 65,536 cycles in 38,152 beats, which would grow from 34 to 258 bits a
beat, from 1.3 Mbit to about 9.8 Mbit. That is more than the rest of the
build's memory. ``pz_out_stage`` takes soft output as the parameter SOFT,
which is 1 by default and 0 in the terminal top. With SOFT = 0 no soft
storage is built and ``m_axis_tsoft`` of the stage is constant zero.

8.8 Drain
---------

The output stage holds a block from the cycle after the block's first E8
beat through its release end and until its frame has left the FIFO. Its
``idle`` output is high in every cycle in which it holds no block, which is
when no such block remains and ``m_axis_tvalid`` is low. The last beat of a
frame of F beats leaves the release buffer in cycle due + F - 2, whether it
is sent or discarded, and the release end is the next cycle, due + F - 1.
``idle`` can therefore rise from cycle due + F, for a cut frame as for a
frame sent to a ready sink. ``idle`` is high in the cycle of a
block's first E8 beat and falls in the next cycle. The terminal sequencer
uses it to find the drained state of section 13.6.

9 Configuration
===============

9.1 Copies
----------

The register block holds the configuration (``pz_cfg_t``) in three copies.

* The shadow copy is written by software.
* The pending copy is loaded from the shadow when a COMMIT passes its check.
* The active copy is loaded from the pending copy at an accepted
  start-of-block.

A block therefore only ever sees a configuration that was checked as a
whole. Shadow writes after a COMMIT do not reach a pending or active copy
until the next COMMIT.

9.2 Commit
----------

A COMMIT is checked in the cycle of its APB write. It is refused when a code
exceeds the build's N_MAX, a shortening exceeds k - 1, the pattern field is 3,
the iteration count is outside 1 to 8 (terminal build), early termination is
enabled with ET_MIN outside 1 to 8 (terminal build), or constant-delay mode
is selected with a total outside [natural, natural + P_MAX]. A refused commit
sets the sticky configuration-error bit, raises its interrupt and leaves the
pending and active copies unchanged. A valid commit replaces any commit still
pending. The combining rule (DECODE[5]) is not checked, since both of its
values are valid, and it travels with the other decoder fields.

A pending commit is applied at the first start-of-block accepted after the
cycle of the COMMIT write. A start-of-block in the same cycle as the COMMIT
write runs with the previous active configuration.

Each applied commit increments the configuration index, which every block's
status word carries.

9.3 Lowering the total
----------------------

A commit that lowers the programmed total by d cycles, or leaves
constant-delay mode (d = old total - L_LINK), would make a block due before
an earlier block's output has ended. Such a commit stays pending, shown in
the status register, until the input has been idle (no accepted beat inside a
block) for at least d cycles, and then applies at the next start-of-block.
Block B's first beat is then due no earlier than the cycle after the last
beat of the block before it, because that block gives at most T beats.
Raising the total or entering constant-delay mode applies at the next
start-of-block. The idle count is zero after reset and saturates.

9.4 Encoder setting
-------------------

The encoder's codes have their own pending copy, loaded by ENC_COMMIT and
applied at the first accepted information beat of the next encoder block. It
is independent of decoder traffic and of the wait in section 9.3. The
register block offers the setting on ``enc_cfg_blk`` (the pending copy when
one is pending, else the active one) and loads it into the active copy when
the encoder pulses ``enc_blk_start``. The terminal build has no encoder
setting.

9.5 Terminal build
------------------

In the terminal build one active configuration serves every block in
flight, so every valid commit waits for drain. While a valid commit is
pending the register block holds ``cfg_wait`` high, and the sequencer starts
no block while ``cfg_wait`` is high and ``drained`` is low. The pending copy
is offered on ``cfg_blk`` only while ``drained`` is high, and it applies at
the next accepted start-of-block. A valid COMMIT while one is pending
replaces it and waits for drain in the same way. The rule of section 9.3 is
not used, because drain already orders the frames. The iteration field is
checked at COMMIT (1 to 8). A COMMIT write waits until the latency check has
settled on the shadow (interface, section 4.6).

9.6 Proof
---------

The register block of the link build is proved to move its active copy only
at a block start. The proof is unbounded (k-induction) and leaves the APB
port, the latency controller's inputs and every event input free, with
``rst_n`` low in the first cycle only. Its properties are listed below. The
same four properties run as concurrent assertions of ``pz_regs`` in every
test that holds the register block (``regs``, ``regs_term`` and the link and
terminal top tests).

=====================  ==========================================================
Property               Statement
=====================  ==========================================================
decoder fields         the active copy's decoder fields change only in the cycle
                       after ``blk_start``
encoder fields         the active copy's encoder fields (``enc_row``,
                       ``enc_col``) change only in the cycle after
                       ``enc_blk_start``
decoder start          after ``blk_start`` the decoder fields equal those of
                       ``cfg_blk`` in the cycle of the start
encoder start          after ``enc_blk_start`` the encoder fields equal those of
                       ``enc_cfg_blk`` in the cycle of the start
=====================  ==========================================================

The run is given in the table below, with the time that ``make formal``
reports. Its elapsed time, on a shared machine with a load average of about
50 on eight cores, was 12 s.

=======  ==============  =====  =====  ========
Run      Engine          Mode   Depth  Time
=======  ==============  =====  =====  ========
regs     smtbmc (yices)  prove  8      5 s
=======  ==============  =====  =====  ========

10 Constant-delay mode
======================

In constant-delay mode the first output beat of every block leaves exactly
L_TOTAL cycles after its first input beat. The pad is applied in the release
buffer. The range of L_TOTAL is checked at COMMIT against the natural
latency L of the shadow configuration, L <= L_TOTAL <= L + P_MAX.

=========  ==================================================  =========
Build      L                                                   P_MAX
=========  ==================================================  =========
link       L_LINK (section 6.2), for every configuration       1,024
terminal   L_TERM = 16 + (2I - 1)*K*T + 36 + 2,056 + L_OUT_T   65,536
=========  ==================================================  =========

In L_TERM, T = 32*Br*Bc with Br = ceil((n2 - s2)/32) and
Bc = ceil((n1 - s1)/32), K = 3 when T = 32 and 2 otherwise, and I is the
iteration count. L_OUT_T is the output stage's packing lead of the terminal
build. The spread of L_TERM over every configuration is 61,344 cycles, so
any two terminal configurations can share one total.

11 Errors
=========

Every error outcome is listed below.

==============================  ================================================
Event                           Outcome
==============================  ================================================
tvalid low inside a block       the block is aborted: no output frame, abort
                                counter increments, its tag is kept as the last
                                aborted tag, interrupt status bit set
start-of-block inside a block   the current block is aborted as above and the
                                new block starts at that beat
beat outside a block            discarded and counted
FIFO full at a release          block cut (section 8.4), overrun counted
invalid COMMIT                  refused, sticky error, interrupt
no codeword in a line           Cd = y, F = beta
combining missed or refused     decoded with R_in, counted, interrupt
                                (section 16.4)
block to keep with no buffer    not kept, counted, interrupt (section 16.4)
free
kept frame dropped whole        its buffer is freed (section 16.2)
==============================  ================================================

An abort is signalled by the input formatter in the cycle of the gap or of
the marker. E1 drops only the aborted block's lines, and T1 ends the
block's write framing after the beat that E1 delivers in the abort cycle
(sections 5.4 and 7.3). Later stages never see the block because it has no
descriptor.

12 Reset
========

``rst_n`` resets every control register, counter, pipeline valid bit and the
configuration to its reset value. Every combining buffer is FREE after
reset, so COMB_HELD reads zero, and a block that asks to combine with a
buffer held before reset is reported as missed. SRAM contents are not reset and nothing
depends on them after reset. While ``rst_n`` is low no port accepts a
transfer (``s_axis_tready``, ``pready``, ``m_axis_tvalid`` and ``irq`` are
low). Ready signals rise at the first rising edge of ``clk`` at which
``rst_n`` is high, so the first transfer completes at the edge after it.
A block in progress when reset is asserted is lost and not counted.

13 Terminal build
=================

13.1 Datapath
-------------

The terminal build (``pz_term_top``) decodes with one half-iteration engine
and one transpose memory, both sized for N_MAX = 256. A block makes 2I passes
through the engine, where I (1 to 8) is the iteration field of its
configuration. Pass p decodes rows when p is even and columns when p is odd,
and uses the half-iteration parameter set HIp. Pass 0 takes its beats from
the combining store, which passes the formatter's beats on L_COMB cycles
later (section 16), with W = 0. Every later pass takes R and W from the
transpose memory, which the previous pass wrote. The last pass (2I - 1,
always a column pass) feeds the output stage, which is the link build's
unit sized by parameter.

Units shared with the link build are the same files. Build-dependent values
(N_MAX, the transpose read lead and depth, the output lead L_OUT_T and
P_MAX) are parameters that each top derives from its own N_MAX through
package functions, so no unit reads a constant that belongs to one build or
one size only.

13.2 Slots and interleave
-------------------------

The block time is T = 32*Br*Bc (section 3), which can be any multiple
32*Br*Bc with Br and Bc from 1 to 8. A slot is T consecutive cycles of the
engine input. A pass takes one slot. Between two passes of one block the
engine output must be written and read back from the transpose memory, which
needs a write-to-read delay of at least T + 8 cycles. K blocks are therefore
interleaved, with

  K = 1 + ceil((L_ENG + 8)/T),

so K*T - L_ENG >= T + 8 for every T. L_ENG + 8 lies between 33 and 64 at
every N_MAX (37 to 44), so K is 3 when T = 32 and 2 for every larger T, and
the unit finds it with a compare and no divide. A block whose
pass 0 runs in slot j runs pass p in slot j + p*K. All blocks in the decoder
share one configuration (section 13.6), so they share T and K.

With t0 the cycle in which the start-of-block beat is accepted, the first
beat of pass p enters the engine at

  S_p = t0 + L_FMT + L_COMB + p*K*T,

with L_COMB = 14. The slot grid is kept on the ``s_axis`` timeline
(section 13.4), and each pass it schedules reaches the engine L_COMB cycles
later, with its transpose read start and its abort.

The events of pass p are listed below.

=============================================  ==================================
Event                                          Cycle
=============================================  ==================================
first engine input beat                        S_p
transpose read start (p >= 1)                  S_p - TP_RD_LAT, with TP_RD_LAT = 12
                                               and rd_w0 = S_(p-1) + L_ENG
first engine output beat                       S_p + L_ENG
transpose write start-of-block (p < 2I-1)      S_p + L_ENG
descriptor and due cycle out (p = 2I-1)        S_p + L_ENG
output transpose read start                    S_(2I-1) + L_ENG + L_TP
first ``m_axis`` beat                          t0 + L_TERM, or t0 + L_TOTAL
=============================================  ==================================

The passes use the engine and the transpose memory as follows.

======================  ====================  =======  ==  ====  ===============
Pass                    Engine input          Lines    B   Set   Engine output
======================  ====================  =======  ==  ====  ===============
0                       combining store       rows     Br  HI0   transpose write
2, 4, ..., 2I-2         transpose read beats  rows     Br  HIp   transpose write
1, 3, ..., 2I-3         transpose read beats  columns  Bc  HIp   transpose write
2I-1                    transpose read beats  columns  Bc  HIp   output stage
======================  ====================  =======  ==  ====  ===============

A transpose write takes the pass's lines as write lines (``wr_bw_m1`` is
B - 1 of the pass) and the other axis as read lines. The read for pass
p + 1 gives that pass's lines. Each block is written and read at times that
follow from its own S_p, so the transpose memory needs no bookkeeping across
blocks.

13.3 Natural latency
--------------------

A block's natural latency, from the cycle its start-of-block beat is accepted
to its first output beat with the sink ready, is

  L_TERM = L_FMT + L_COMB + (2I - 1)*K*T + L_ENG + L_TP + L_OUT_T
         = 2 + 14 + (2I - 1)*K*T + 36 + 2,056 + L_OUT_T.

L_TP = T_MAX + 8 = 2,056 is the output transpose's fixed read delay, the same
rule as in the link build, so one output stage serves both builds. L_OUT_T
is the terminal output lead (section 8). The extremes are given below.

=====================  ====  =====  ====  ============================
Code                   I     T      K     L_TERM
=====================  ====  =====  ====  ============================
(32,26) x (32,26)      1     32     3     2,204 + L_OUT_T
(128,120) x (128,120)  4     512    2     9,276 + L_OUT_T
(256,247) x (256,247)  8     2048   2     63,548 + L_OUT_T
=====================  ====  =====  ====  ============================

The t = 2 codes of each size have the same grid and so the same L_TERM. The
spread is 61,344 cycles, below P_MAX = 65,536, so any two terminal
configurations can share one programmed total. In constant-delay mode the
first output beat of every block is due at t0 + L_TOTAL, with
L_TERM <= L_TOTAL <= L_TERM + P_MAX checked at COMMIT against the natural
latency of the shadow configuration.

A terminal top built at a smaller N_MAX takes every term of the formula
from its own size: L_COMB = B_MAX + 6, L_ENG = B_MAX + 28, L_TP = T_MAX + 8
and L_OUT_T from section 8.5. K stays 3 at T = 32 and 2 for every larger T,
because L_ENG + 8 lies between 37 and 44. COMMIT accepts only codes up to
N_MAX, and P_MAX stays 65,536. The terms at the two sizes that are built
and tested are given below. L_TERM moves with any change of L_OUT_T in
section 8.5.

=====  ======  =====  =====  =======  ====================
N_MAX  L_COMB  L_ENG  L_TP   L_OUT_T  L_TERM
=====  ======  =====  =====  =======  ====================
64     8       30     136    96       272 + (2I - 1)*K*T
256    14      36     2,056  400      2,508 + (2I - 1)*K*T
=====  ======  =====  =====  =======  ====================

The formula is the sum of the steps of a block through the terminal build,
and each step is a part of the latency proof of section 6.4. The lat_due
run proves that the due cycle is t0 + L_TERM, or t0 + L_TOTAL. The lat_pass
run proves, for any number of blocks without aborts, that pass p enters the engine at
t0 + L_FMT + L_COMB + p*K*T and that the descriptor of the last pass leaves
at t0 + L_FMT + L_COMB + (2I - 1)*K*T + L_ENG. From there the output transpose adds
L_TP and the output stage L_OUT_T, as in the link build.

13.4 Input ready
----------------

The sequencer keeps a bitmap of the slots from the current one on, with one
bit for each slot that a block already started will use (at most
2*8*3 = 48 slots). Slot s is a free pass-0 slot when the slots s, s + K, ...,
s + (2I - 1)*K are all unused. On the ``s_axis`` timeline a slot starts
L_FMT + L_COMB cycles before its engine slot.

The decoder is idle in a cycle when no block is at the input and every block
that was accepted and not aborted is within L_COMB cycles of its last engine
output beat (the cycle is later than S_(2I-1) - L_COMB + L_ENG + T - 1). The
rule is kept on the ``s_axis`` timeline because a block accepted in that
cycle also reaches the engine L_COMB cycles later. While the decoder is
idle, every cycle counts as the start of a free slot, and the slot grid is
anchored at the next accepted start-of-block. Otherwise slots start every T
cycles on the grid of the last anchor.

``s_axis_tready`` is high in these cases:

* outside a block, in a cycle that starts a free pass-0 slot, when no valid
  commit waits (section 13.6),
* inside a block, in every cycle except one that presents a start-of-block
  beat (``tvalid`` and ``tuser[0]`` both high).

Inside a block ``s_axis_tready`` therefore depends on ``s_axis_tvalid`` and
``s_axis_tuser[0]`` in the same cycle. A block starts only with a
start-of-block beat accepted at the start of a free pass-0 slot. A beat
without start-of-block accepted there is discarded and counted as a beat
outside a block, and the slot stays unused.

A source that is always valid fills each group of K blocks into 2*I*K
consecutive slots, so the input rate in steady state is exactly 32/(2I)
soft values per cycle.

13.5 Aborts
-----------

A gap (``tvalid`` low inside a block) aborts the block in that cycle, as in
the link build: the abort counter increments, the tag becomes the last
aborted tag and the interrupt bit is set. A start-of-block beat inside a
block is not accepted, because ``s_axis_tready`` is low in that cycle. The
current block is aborted in that cycle, and the marked beat waits for the
next free pass-0 slot, where it is accepted as a new block. This differs
from the link build, which accepts the marked beat at once.

An aborted block releases every slot it held from the cycle after the abort,
and it no longer counts for the idle rule. ``s_axis_tready`` stays low until
the start of the next free pass-0 slot, which is the next cycle when the
decoder is then idle. The block has no descriptor and gives no output frame.

With t_a the cycle of the abort, the abort reaches the engine at
t_a + L_COMB. The engine drops the beats of the block that it still holds
then and delivers those that leave up to that cycle (section 5.4), which are
the pass-0 output beats from S_0 + L_ENG to t_a + L_COMB. A block aborted
after at least L_FMT + L_ENG accepted beats (t_a >= t0 + L_FMT + L_ENG)
therefore has output beats, and its transpose write start-of-block is raised
at S_0 + L_ENG as for any pass. The transpose memory writes those beats as
section 7.3 describes, and no read is ever started for them. A block aborted
after fewer beats has no engine output and raises no write start.

13.6 Configuration change
-------------------------

Every valid COMMIT in the terminal build waits for the decoder and the
output stage to drain, so one configuration serves every block in flight.
While a valid commit waits, no new block starts (``s_axis_tready`` stays low
at slot starts), and blocks already started run to the end on their own
schedule. The decoder and output stage are drained in a cycle when the
decoder is idle (section 13.4) and the output stage holds no block. The
output stage holds a block from its descriptor hand-over until the later of
the block's release end (due + F - 1, F being the frame's beat count) and
the ``m_axis`` transfer of its last beat. In the first cycle that is
drained, ``s_axis_tready`` rises, and the pending configuration applies to
the next accepted start-of-block, which anchors a new slot grid. A
start-of-block accepted in the cycle of the COMMIT write still runs with the
previous configuration. No block's latency moves because of a change.

A sink that never accepts keeps the drain, and so the commit, waiting. The
lowering-the-total rule of section 9.3 does not apply in the terminal build,
because the drain already keeps frames in order. The iteration field (1 to
8) is checked at COMMIT, and a value of 0 or more than 8 refuses the commit.

13.7 Capacity
-------------

A block's pass data is read back at most K*T - L_ENG + T cycles after its
first write, which is 6,108 cycles at T = 2,048. The transpose memory
therefore needs more than 3,054 words per bank, and has DEPTH = 3,072.

At most K + 1 blocks are in the decoder at once, counted from the accepted
start-of-block to the descriptor hand-over of the last pass. The sequencer
holds four descriptors. A block's passes all fall in one slot residue modulo
K, and the next block of that residue runs its pass 0 at least K slots after
the last pass of the block before. That block hands its descriptor over
L_ENG cycles after its last pass starts, and the next one takes a
descriptor L_FMT + L_COMB - 1 cycles before its pass 0 reaches the engine,
so the two never hold descriptors at once while L_FMT + L_COMB + L_ENG <= K*T
(52 <= 96 cycles at N_MAX = 256 and T = 32). The two first-output holders
of the sequencer cover every L_ENG below 64 cycles, since passes start at
least 32 cycles apart. Blocks between the descriptor hand-over and the end
of their frame number at most (L_TP + L_OUT_T + P_MAX + T_MAX)/64 + 4, about
1,100, which sizes the output stage's queues. Its release buffer holds
38,152 beats of 32 bits (section 8.7), and its output transpose 16 banks of
256 words of 32 bits on 256x32 macros (section 8.3).

14 Encoder
==========

14.1 Operation
--------------

The link build holds a systematic product encoder (``pz_enc``) with its own
streams and its own code setting. It takes the information bits of a block
densely, 32 per beat, and gives the block's code grid (section 3) at one grid
beat per cycle, with shortened rows and positions as 0. The row code
(n2, s2) and the column code (n1, s1) are chosen independently from the codes
of the encoder's build size N_MAX, with 0 <= s <= k - 1.

The encoder can be built at N_MAX = 32, 64, 128 or 256, and then takes every
code with n <= N_MAX, of either t (section 17.1). The link build places it
at N_MAX = 128, so codes 0 to 2 ((32, 26) to (128, 120)) and 4 to 6
((32, 21) to (128, 113)) are taken there. At N_MAX = 256 codes 3 and 7
((256, 247) and (256, 239)) are taken as well. Any other N_MAX stops
elaboration with an error.

A block starts with the information beat that carries the start-of-block
marker. In the cycle that beat is accepted the encoder takes the register
block's ``enc_cfg_blk`` (the encoder pending copy when one is pending,
otherwise the encoder active copy) and pulses ``enc_blk_start``, which loads
that setting into the active copy. The encoder is independent of decoder
traffic and of the wait of section 9.3.

The information bits of a block are its information positions (rows s1 to
k1-1, positions s2 to k2-1) in row-major order, 32 per beat, bit 0 first.
This is the order in which the decoder packs its output frames, so a decoded
frame carries the encoder's input. A block's information starts on a new beat
and takes

  I = ceil((k1 - s1)*(k2 - s2)/32)

beats. The unused high bits of its last beat are ignored.

The output is the block grid of section 3: T = 32*Br*Bc beats, grid row
floor(q/Br) in beat q and grid position 32*(q mod Br) + i in lane i. The
first beat carries the start-of-block flag and beat T-1 carries ``tlast``.
Grid rows fall into four kinds, as the table below shows.

================================  ============================================
Code row                          Content
================================  ============================================
0 to s1-1                         zero
s1 to k1-1                        zero below s2, information at s2 to k2-1,
                                  BCH parity at k2 to n2-2, overall parity at
                                  n2-1
k1 to n1-2                        column BCH parity
n1-1                              column overall parity
================================  ============================================

14.2 Row and column parity
--------------------------

A code's generator is g(x), the field polynomial of section 2.1 for t = 1
and m1(x)*m3(x) of section 17.1 for t = 2, and its degree d is m or 2m. The
row parity is the remainder of the row's information polynomial times x^d2
divided by g(x) of the row code, with position j < n2-1 standing for
x^(n2-2-j), so position n2-2-e holds the coefficient of x^e. A 32-bit
parallel LFSR takes one grid beat of a row per cycle. Its state is a d2-bit
remainder, and a step multiplies it by x^32 and adds the beat's 32
positions, each a constant remainder, so a step is a fixed XOR network per
code. The remainder after the row's last beat is its BCH parity, and
position n2-1 takes the even parity of the row. Networks are built only for
the codes of the build size, so a build at N_MAX = 128 holds no logic for
m = 8. The state register is 2m bits wide for the largest m of the build,
and a t = 1 code uses its low m bits.

Column parity is accumulated for every grid position over the rows s1 to
k1-1 after their row parity has been inserted. Each position has a serial
LFSR of g(x) of the column code, stepped once per row, and a parity bit. The
d1 column BCH parity rows (m1 or 2*m1, up to 14 in the link build) are
shifted out of these LFSRs, most significant bit first, and the overall
parity row follows. The LFSRs are 2m bits wide for the largest m of the
build and hold the state left-aligned, so the top bit is the next parity
row bit for every code. Because the product code is linear, the
parity rows are row codewords too, and every row and every column of the
grid has zero syndrome and even parity.

14.3 Pipeline
-------------

Accepted words enter a buffer of three 32-bit words, kept as a ring so that
a pop moves only its head. A grid sequencer walks the block's grid beats and
issues one per cycle when the beat's information bits are in the buffer and
the output has room. The description of the next beat (kind, lane range, bit
span, row end, information end and block end) is loaded into registers one
beat ahead, so the issue decision needs only the offset plus the bit span
and the word count. An information beat takes its bits from a 64-bit window
over the two oldest words. The product (k1 - s1)*(k2 - s2) that closes a
block's input is formed in the cycle after its start-of-block beat, and only
whether the block outlasts its first word is decided in that cycle. The
stages after the sequencer are listed below.

======  ======================================================================
Stage   Work
======  ======================================================================
1       issue register: beat kind, lane range, window and bit offset
2       window rotated and masked, information placed in its lanes
3       LFSR input term and parity of the beat
4       row LFSR step, row parity inserted on the row's last beat
5       column LFSR step, or a column parity row shifted out
6       output queue of eight beats, read by ``m_axis_code``
======  ======================================================================

The sequencer counts the beats in stages 1 to 6 and issues only while fewer
than eight are held, so the pipeline never stalls and ``m_axis_code_tready``
reaches no stage but the output queue.

When the encoder is idle and the sink is ready, the first grid beat of a block
is valid L_ENC = 8 cycles after its start-of-block beat is accepted. The
following beats leave one per cycle as long as the information they need has
been accepted. A block whose start-of-block beat is accepted before the
previous block's last grid beat is issued follows that beat with no idle
cycle, whatever its setting. Information bits are taken at most 32 per
cycle and the grid needs fewer in every parity beat and zero row, so with
the source always valid the buffer never runs empty inside a block and the
grid runs at one beat per cycle.

14.4 Input rules
----------------

``s_axis_info_tready`` falls only where the buffer is full, which happens
when the grid takes fewer bits than a beat brings (shortened rows, the
parity part of rows, parity rows) or when the sink stalls. A block is open
from the acceptance of its start-of-block beat until I words of it have
entered the buffer. The cases outside normal operation are settled below.

=======================================  ====================================================
Case                                     Outcome
=======================================  ====================================================
tvalid low inside a block                the encoder waits, nothing is lost, and
                                         ``m_axis_code_tvalid`` falls once the grid needs
                                         bits that have not arrived
start-of-block beat inside an open       the block is completed with its remaining
block                                    information bits taken as zero, ``enc_error``
                                         pulses, and the marked beat is not accepted until
                                         the block is complete, then starts the next block
beat without start-of-block outside a    accepted and discarded, ``enc_discard`` pulses
block
``rst_n`` low inside a block             the block is lost, the encoder then waits for a
                                         start-of-block
=======================================  ====================================================

For a start-of-block inside a block, the encoder enters one zero word per
cycle into the buffer, as space allows, in place of each missing beat. The
grid of the block is a full product codeword. ``enc_error`` pulses once, in
the first cycle that the marked beat is presented. Its acceptance is
delayed by at least one cycle after the last zero word.

While ``rst_n`` is low, ``s_axis_info_tready`` and ``m_axis_code_tvalid`` are
low, and the buffer, the grid sequencer, the pipeline and the output queue
are emptied. Ready rises at the first rising edge of ``clk`` at which
``rst_n`` is high.

14.5 Proof
----------

The proof property is that every block leaving the encoder's parity datapath
has zero syndrome and even parity in every row and every column, with the
shortened positions at 0 and the grid framing (start-of-block on beat 0,
``tlast`` on beat T-1). For a t = 2 row or column the syndromes are S1, S3
and the parity, so an LFSR of m1(x) alone, whose lines have S1 = 0, fails
the check. The same properties are checked in simulation on every block of
the code stream by ``pz_enc_syndrome_chk``, which the encoder and link
encoder testbenches instantiate at every build size. The checker sums each
column's S1 and S3 by Horner's rule, one row at a time (the sum times a, or
a^3, plus the row's bit), and tests S3 where the line's code has t = 2. In
the testbenches every grid beat is also compared with the model, whose
grids are checked against product codes built from the galois library's
BCH codes before the files are written. The proofs run at N_MAX = 32, so
every block is a 32 by 32 grid of size 0, (32, 26) or (32, 21) in each
direction, with free shortening and one beat per row.

The proof is split at the input of the parity datapath (stage 2). The
whole-encoder run shows that every row entering the datapath is the next row
of its block's grid. In simulation the same rule runs as an assertion of
``pz_enc`` (``a_grid_order``) at every code size. The datapath run shows that
such rows give zero syndromes. Both are unbounded (k-induction). The
whole-encoder harness states the sequencer's invariants, so its induction
closes at 2 steps and fails at 1, within its depth of 6. The datapath
harness states the contents of every stage register, so its induction is
over one cycle, which is depth 2 because the clocked properties compare the
values before each edge. Both runs pass on the present design. The table
below gives the processor time of each last run and its elapsed time, each
run alone on one core of a shared machine.

==========  =====================================  =================  =====  =====  ===================
Run         Checked                                Engine             Mode   Depth  Time
==========  =====================================  =================  =====  =====  ===================
enc         rows issued to the datapath follow     smtbmc (yices)     prove  6      5 s (11 s elapsed)
            the grid of the setting offered at
            their block's start, in order, with
            nothing skipped
enc_path    every row and column of every block,   smtbmc (bitwuzla)  prove  2      157 s (488 s
            shortened positions and framing at                                          elapsed)
            the datapath output
==========  =====================================  =================  =====  =====  ===================

The datapath run's induction step did not finish within 600 s with yices or
within 400 s with boolector, and abc pdr had not closed the harness after
300 s, so it runs on bitwuzla. A run under a limit of 600 s ran out of time
on a more heavily shared core, so the limit is 900 s. The harness parameter
T_MODE can hold both codes at t = 1 (0) or t = 2 (1), and the shipped run
leaves each block's row and column t free (2), so changes between t = 1 and
t = 2 codes on back-to-back blocks are covered.

The test of S3 was checked on a copy of the datapath whose t = 2 codes use
an LFSR of m1(x) alone (m parity bits in each t = 2 row and m column parity
rows). The datapath run fails on it. A bounded run from reset that keeps only the
checker's properties fails the row property at step 6 on a t = 2 row with
S1 = 0 and even parity but S3 != 0. With the rows held at t = 1 and the
columns at t = 2 (bit in row 0 and lane 0, no shortening), the same run
fails the column property at the block's last row, again with S1 = 0 and
even parity but S3 != 0.

In the whole-encoder run the settings (t and shortening of each code),
input gaps, start markers, discards, information bits and sink stalls are
free, and ``rst_n`` is low in the first cycle only. Each block's shape is taken from the
sequencer when the block's first row is issued. The harness keeps the setting
offered at each start beside the buffer entry of the block's marked word and
then beside the block being walked. It states as properties of its own that
the buffer ring indices agree with the word count, that the shape of every
marked word in the buffer and the shape being walked are those of the kept
setting, and that the registered next beat and row count agree with the rows
issued so far.

The datapath is linear in its information bits, and no information bit
reaches its control, so zero syndromes for every block with a single set
information bit give zero syndromes for every block. The datapath harness
therefore sets one information bit per block, at a row and lane held for the
run, and gives the rows of back-to-back blocks in grid order with free input
gaps and free row and column codes and shortenings for each block. Every
register of such a block is then a known function of the picked row and
lane, the block's codes and shortenings and the last row that left the
datapath, and the harness states it as a property:

* each beat in a datapath stage carries its row's kind, framing and code
  indices, and its data is the picked bit before the row parity, the picked
  row codeword after it, and at the output the row codeword wherever the
  picked column codeword is set;
* each column state set by the picked row codeword is x^(r-p+d) mod g(x),
  held left-aligned, after information row r of a block whose bit is in row
  p (d = m or 2m), and is shifted up once per column parity row;
* the checker's column S1, S3 and parity and the datapath's column parity
  are those of the picked column codeword's rows up to the last row;
* every other column is clear.

The datapath's column parity keeps the last block's overall parity until
the next block's first information row, so it is not stated over the
shortened rows. The harness builds the expected values as constant tables
from the generators and fields of sections 2.1 and 17.1, not from the
datapath.

The following are not covered by the proofs and are checked in simulation
only, where every grid beat is compared with the reference model:

* the placement of each information bit in its grid position;
* the output queue and the framing at ``m_axis_code``;
* sizes 1 and 2 ((64, 57), (64, 51), (128, 120) and (128, 113)) and more
  than one beat per row.

15 Unit interfaces
==================

15.1 Time base
--------------

The top holds one free-running cycle counter ``now`` (TIME_W = 24 bits,
wrapping). Units that schedule by time compare cycles modulo 2^24. Every
schedule below is stated from t0, the cycle in which a block's first beat is
accepted at ``s_axis``.

15.2 Input formatter
--------------------

``pz_in_fmt`` accepts ``s_axis`` and gives, L_FMT = 2 cycles after a beat is
accepted, a grid beat (R of 32 lanes with empty lanes filled, ``sol``,
``eol`` and ``beat`` of the grid row) to the combining store, which passes
it on to E1 L_COMB cycles later. In the cycle a start-of-block is accepted it
pulses ``blk_start`` with the block's sequence number (one more than the
previous block's, wrapping), its tag (``s_axis_tuser[64:1]``), its combining
request (``blk_req``, ``s_axis_tuser[69:65]``) and the configuration it runs
with, which it takes from the register block's ``cfg_blk``. The tag and the
request of later beats are ignored. In the cycle of
the T-th beat it pulses ``blk_done``. In the cycle of a gap or of a
start-of-block inside a block it pulses ``blk_abort`` with the aborted
block's sequence number and tag. A beat outside a block pulses ``discard``.

In the terminal form (parameter ``TERMINAL`` = 1) the formatter takes
``slot_open`` from the sequencer, which is high in the first cycle of a free
pass-0 slot on the ``s_axis`` timeline when no valid commit waits.
``s_axis_tready`` is ``slot_open`` outside a block and
``!(s_axis_tvalid && s_axis_tuser[0])`` inside one, so a start-of-block
inside a block is refused and aborts the block in that cycle (section 13.5).
Every other output keeps its link meaning. With ``TERMINAL`` = 0 the
formatter holds ``s_axis_tready`` high outside reset and ignores
``slot_open``.

15.3 Register block
-------------------

``pz_regs`` drives ``cfg_blk``, the configuration that a block starting in
the current cycle runs with (the pending copy when it may apply now,
otherwise the active one), and loads it into the active copy when
``blk_start`` pulses. It takes the event pulses of the other units for its
counters and interrupts. Its parameters are N_MAX, BUILD, NB (LINK_NB,
and the terminal top passes TERM_NB) and VERSION (4). Its ports beyond APB
are listed below.

==============  ===  ===========  ==========================================================
Port            Dir  Type         Meaning
==============  ===  ===========  ==========================================================
cfg_blk         out  pz_cfg_t     configuration of a decoder block starting this cycle
cfg_blk_index   out  8 bits       configuration index of that block
blk_start       in   1            decoder start-of-block accepted
in_block_beat   in   1            beat accepted inside a block (link, idle count)
cfg_wait        out  1            terminal: a valid commit waits for drain, low in the link
drained         in   1            terminal: decoder and output empty, from a register
enc_cfg_blk     out  pz_cfg_t     link: encoder codes (enc_row, enc_col) of an encoder
                                  block starting this cycle
enc_blk_start   in   1            link: encoder start-of-block accepted
enc_blk_done    in   1            link: last grid beat of an encoder block accepted
enc_error       in   1            link: start-of-block inside an encoder block
enc_discard     in   1            link: information beat outside an encoder block
ev_blk_done     in   1            decoder block input completed
ev_blk_abort    in   1            decoder block aborted, with ev_abort_tag
ev_discard      in   1            beat outside a block
ev_overrun      in   1            frame cut or dropped
ev_fail         in   1            frame released with pass = 0
comb_held       in   NB           HELD buffers of ``pz_comb``, read as COMB_HELD
comb_rel_valid  out  1            COMB_RELEASE write, in its APB access cycle
comb_rel_mask   out  NB           bits written as 1 with their byte strobe, with
                                  ``comb_rel_valid``
ev_comb_missed  in   1            combining missed or refused (section 16.4)
ev_not_kept     in   1            block to keep failed with no buffer taken
ev_et_term      in   1            terminal: a block terminated early, counted in ET_BLOCKS
ev_et_bypass    in   1            terminal: a bypass pass's first beat entered the engine,
                                  counted in ET_BYPASSES
lat_act_cfg     out  pz_cfg_t     active copy, to the latency controller
lat_chk_cfg     out  pz_cfg_t     shadow copy, to the latency controller
lat_natural     in   20 bits      natural latency of the active configuration
lat_chk_ok      in   1            total of the shadow within its range
lat_chk_ready   in   1            lat_chk_ok is valid for the current shadow
irq             out  1            interrupt
==============  ===  ===========  ==========================================================

``pz_lat_ctrl`` gives the natural latency, checks a total against its range
and gives each block's due cycle. In the link build ``natural_latency`` is
L_LINK, ``chk_ready`` is always high and ``blk_due`` is ``now`` plus the
block's latency in the cycle of ``blk_start``, with ``blk_due_valid`` equal
to ``blk_start``. In the terminal build the latency is computed from the
configuration in a pipeline without a divider. ``natural_latency`` is
L_TERM of ``act_cfg`` five cycles later, ``chk_ok`` is the range check of
``chk_cfg`` six cycles later, and ``chk_ready`` is high when ``chk_cfg``
has not changed for six cycles. ``blk_due_valid`` pulses exactly 7 cycles
after ``blk_start``, with ``blk_due`` = t0 + L_TOTAL, or t0 + L_TERM with
constant delay off, where t0 is ``now`` in the cycle of ``blk_start``.
Block starts must be at least 8 cycles apart, which every terminal slot
(T >= 32) meets. The parameters are BUILD, N_MAX, P_MAX and OUT_LAT_T
(L_OUT_T). Each top passes its own N_MAX and P_MAX, and the terminal top
passes the L_OUT of its N_MAX (section 8.5) as OUT_LAT_T.

15.4 Sequencer
--------------

``pz_iter_seq`` stores descriptors and drives every stage. For each stage k
(1 to 8) it gives, in every cycle, the framing and ``eng_ctx_t`` of the beat
that enters Ek (valid, sol, eol, beat and context, with the void-line flag of
the current line). For each transpose Tk (1 to 7) it gives the write
start-of-block and shape in the cycle of Ek's first output beat of the block,
and the read start command L_TP - RD_LAT cycles after the block's first
write, RD_LAT = B_MAX + 4 being the read lead (8 at N_MAX = 128). For the
output stage it gives the block's descriptor and due cycle in
the cycle of E8's first output beat of the block.

E1 is framed on the combining store's timeline. The sequencer delays each
start-of-block by L_COMB before it loads stage 1, and it takes E1's abort
(``e1_abort``, ``e1_abort_seq``) from the store's ``out_abort_valid`` and
``out_abort_seq``, which are the formatter's abort L_COMB cycles later. E1
and T1 take the same abort. The formatter's own abort (``blk_abort``) only
ends the open block, which then gets no descriptor. The descriptor's
combining field comes from ``blk_done_comb``, the store's ``cur_comb``, in
the cycle of ``blk_done``.

15.5 Transpose memory
---------------------

``pz_tmem`` is sized by the parameters below. Each top sets them, with
N_MAX, DEPTH and RD_LAT as in sections 7.1 and 7.2.

==========  ===============  ============================================
Parameter   Default          Meaning
==========  ===============  ============================================
N_MAX       128              largest code length, B_MAX = N_MAX/32
SYM_W       11               bits per symbol
DEPTH       576              words per bank
RD_LAT      LINK_TP_RD_LAT   cycles from ``rd_start`` to the first read beat
MACRO_BITS  4096             RAM wrapper threshold for macros
==========  ===============  ============================================

``pz_tmem`` has the ports below. Read beats leave exactly RD_LAT cycles after
``rd_start`` plus the beat index.

==================  ===  ===============================================
Port                Dir  Meaning
==================  ===  ===============================================
now                 in   cycle counter
wr_valid            in   write beat valid
wr_sob              in   first beat of a block
wr_bw_m1            in   beats per write line minus 1, taken at wr_sob
wr_rb_m1            in   beats per read line minus 1, taken at wr_sob
wr_seq              in   sequence number of the block, taken at wr_sob
wr_data             in   32 symbols
abort_valid         in   abort of the block that abort_seq names
abort_seq           in   sequence number of the aborted block (section 7.3)
rd_start            in   start reading a block
rd_w0               in   cycle of that block's first write beat
rd_bw_m1, rd_rb_m1  in   shape of that block
rd_valid            out  read beat valid
rd_sol, rd_eol      out  first and last beat of a read line
rd_beat             out  beat index in the read line
rd_data             out  32 symbols
==================  ===  ===============================================

Read beat q' of a block holds read line x = floor(q'/Br') at beat
b' = q' mod Br', with lane i taken from write line 32*b' + i at position x.

15.6 Engine units
-----------------

``pz_lrp_sel`` takes one beat per cycle (valid, sol, eol, beat, 32 mags and
32 exclusion flags) and gives ``lrp_set_t`` exactly LRP_LAT = 4 cycles after
the ``eol`` beat. ``pz_tp_dec`` takes one line per cycle (line syndrome and
parity, ``lrp_set_t``, code, shortening, B, pattern count and the line's mag
at every grid position) and gives a ``cand_t`` for each of the 16 patterns
exactly TPD_LAT = 10 cycles later, and reads the mags MAG_LAG = 8 cycles
after the line. Patterns at and beyond P are returned invalid.

Both units take N_MAX as a parameter, as ``pz_hi_engine`` does. A line of
either build may have any B from 1 to B_MAX, and a code longer than N_MAX
is never presented. The field tables of ``pz_tp_dec`` (section 17.4) are
generated from the field polynomials of section 2.1 and committed with
their generator.

15.7 Output stage
-----------------

``pz_out_stage`` takes E8's output beats and the descriptor and due cycle of
each block, and drives ``m_axis``. Its parameters are listed below.

===========  ===================================  ==============================
Parameter    Link default                         Terminal top passes
===========  ===================================  ==============================
N_MAX        LINK_N_MAX (128)                     TERM_N_MAX (256)
L_OUT        L_OUT of N_MAX, section 8.5 (194)    L_OUT of N_MAX (400)
P_MAX        LINK_P_MAX (1,024)                   TERM_P_MAX (65,536)
BEAT_DEPTH   L_OUT + P_MAX + 64                   section 8.7 (38,152)
BLOCK_DEPTH  (L_TP + L_OUT + P_MAX)/32 + 2        section 8.7 (1,098)
FIFO_DEPTH   64                                   64
MACRO_BITS   4,096                                4,096
===========  ===================================  ==============================

The defaults of BEAT_DEPTH and BLOCK_DEPTH hold for any build, so a
terminal top that leaves them out gets larger stores. The ports are listed
below.

=============  ===  =======  ======================================================
Port           Dir  Width    Meaning
=============  ===  =======  ======================================================
now            in   24       cycle counter
in_valid       in   1        E8 output beat valid
in_rsp         in   -        E8 output beat (``eng_rsp_t``)
desc_valid     in   1        first E8 beat of a block, with ``desc`` and ``due``
desc           in   -        block descriptor (``blk_desc_t``)
due            in   24       cycle in which the first ``m_axis`` beat is due
desc_iters     in   4        iterations the block ran, with ``desc_valid``, given on
                             the frame's first beat
comb_taken     in   1        ``pz_comb`` took a buffer for the block, with
                             ``desc_valid``
comb_index     in   3        buffer taken, with ``comb_taken``
m_axis_*       out  -        hard output stream (interface document, section 2.2)
chk_valid      out  1        final check result of a block, one per block in order
chk_pass       out  1        the block passed
chk_keep       out  1        the block asked to be kept
chk_taken      out  1        a buffer was taken for the block
chk_index      out  3        buffer taken
rep_valid      out  1        first beat of a frame with kept set released or dropped
rep_dropped    out  1        the frame is dropped whole, with ``rep_valid``
rep_index      out  3        kept buffer of the frame, with ``rep_valid``
idle           out  1        the stage holds no block (section 8.8)
overrun        out  1        pulse, a block was cut or dropped
fail           out  1        pulse, a block failed its final check
=============  ===  =======  ======================================================

``idle``, ``overrun`` and ``fail`` are driven from registers. The ``chk_*``
outputs are registers of the final check, valid in the cycle of its result,
which is before the block's reads start. The ``rep_*`` outputs are
combinational in the cycle of the frame's release start, because
``rep_dropped`` follows the cut, which depends on ``m_axis_tready`` in the
same cycle.

15.8 Encoder
------------

``pz_enc`` has the ports below. It takes the encoder fields of the
configuration struct and reports four events to the register block.

====================  ===  =====  ==================================================
Port                  Dir  Width  Meaning
====================  ===  =====  ==================================================
s_axis_info_tvalid    in   1      information beat valid
s_axis_info_tready    out  1      information beat ready
s_axis_info_tdata     in   32     32 information bits, first bit in bit 0
s_axis_info_tuser     in   1      start-of-block
m_axis_code_tvalid    out  1      code beat valid
m_axis_code_tready    in   1      code beat ready
m_axis_code_tdata     out  32     lane i = grid position 32*(q mod Br) + i
m_axis_code_tuser     out  1      first grid beat of a block
m_axis_code_tlast     out  1      last grid beat of a block
cfg_blk               in   -      ``pz_cfg_t``, fields enc_row and enc_col
enc_blk_start         out  1      start-of-block beat accepted
enc_blk_done          out  1      last grid beat accepted by the sink
enc_error             out  1      start-of-block presented inside an open block
enc_discard           out  1      beat without start-of-block outside a block
====================  ===  =====  ==================================================

15.9 Terminal sequencer
-----------------------

``pz_term_seq`` runs the pass schedule of section 13. It keeps the slot
bitmap, the slot grid, four block descriptors and the configuration of the
blocks in flight, which it takes at every accepted start-of-block. The slot
grid, the bitmap, the descriptors and ``slot_open`` run on the ``s_axis``
timeline. Each pass that the grid schedules, with its line framing, and each
transpose read start pass through a delay of L_COMB cycles to the engine
side, where the framing, the output holders, the transpose write and the
descriptor hand-over run. Its ports are listed below. Every output is driven
from registers, except ``slot_open`` and ``drained``, which also follow
``commit_wait`` and ``out_idle`` in the same cycle.

==================  ===  =====================================================
Port                Dir  Meaning
==================  ===  =====================================================
now                 in   cycle counter
blk_start           in   start-of-block accepted, with the block's
                         ``blk_seq``, ``blk_tag``, ``blk_cfg`` (``pz_cfg_t``),
                         ``blk_cfg_index`` and ``blk_due``
blk_done            in   the block's T-th beat accepted, with the combining
                         store's ``cur_comb`` on ``blk_done_comb``
blk_abort           in   the block at the input aborts, ``abort_seq``
eng_abort           in   the same abort L_COMB cycles later, from the
                         combining store, ``eng_abort_seq``
commit_wait         in   a valid commit is pending in the register block
out_idle            in   the output stage holds no block
slot_open           out  first cycle of a free pass-0 slot on the ``s_axis``
                         timeline, and no commit waits unless drained
drained             out  decoder idle and ``out_idle`` (section 13.6)
eng_valid           out  framing of the engine input beat: valid, ``eng_sol``,
                         ``eng_eol``, ``eng_beat`` and ``eng_ctx``
eng_from_fmt        out  the engine input is the combining store's beat
                         (pass 0), otherwise the transpose read beat
out_to_stage        out  the engine output beat belongs to a last pass and
                         goes to the output stage, otherwise to the transpose
tp_wr_sob           out  transpose write start-of-block at S_p + L_ENG of a
                         pass before the last, with ``tp_wr_bw_m1``,
                         ``tp_wr_rb_m1`` and ``tp_wr_seq``, and for an
                         aborted block as section 13.5 gives
tp_rd_start         out  transpose read start at S_p - TP_RD_LAT, with
                         ``tp_rd_w0``, ``tp_rd_bw_m1`` and ``tp_rd_rb_m1``
desc_valid          out  descriptor (``blk_desc_t``) and ``desc_due`` of the
                         block whose last pass gives its first output beat
desc_iters          out  iterations the block ran, with ``desc_valid``
out_released        out  every block handed to the output stage is past its
                         release end, due + F - 1
et_first            out  first output beat of a checked pass (section 18.2),
                         in the cycle of ``tp_wr_sob``
et_route            out  the engine output beat belongs to a checked pass
et_info             out  ``et_info_t`` of the checked pass, with ``et_first``
et_valid            in   check result of a pass, with ``et_pass`` and
                         ``et_result`` (``et_info_t``)
ev_et_term          out  a block terminated, in the cycle after its result
ev_et_bypass        out  first engine input beat of a bypass pass
==================  ===  =====================================================

The register block applies a pending commit at a start-of-block only in a
cycle in which ``drained`` is high, and ``commit_wait`` falls when it
applies. The terminal top takes ``out_idle`` from the output stage's
``idle`` output (section 15.7) and asserts that it agrees with
``out_released`` and a low ``m_axis_tvalid``, which is the rule of section
13.6.

16 Soft combining
=================

16.1 Operation
--------------

A block that fails its final check can be kept, and a retransmission of it
is combined value by value with the kept R before it is decoded. The unit
``pz_comb`` holds NB buffers of T_MAX grid beats of R at 5 bits a value,
with NB = 8 in the link build and 4 in the terminal build (top parameter
``NB``). Buffers are filled at the last half-iteration, from the R that the
block was decoded with, and are held only for blocks that failed, so the
store depends on the number of failed blocks awaiting retransmission and
not on the link's round trip.

The start-of-block beat carries the request in ``s_axis_tuser``, read like
the tag.

=======  =========  ======================================================
Bits     Field      Meaning
=======  =========  ======================================================
65       keep       keep the block if it fails its final check
66       combine    combine the block with buffer ``index``
69:67    index      buffer to combine with
=======  =========  ======================================================

A block with all three fields zero is decoded as without soft combining.

16.2 Buffer states
------------------

Each buffer is in one of the states below. Reset puts every buffer in
FREE.

=========  ==============================================================
State      Meaning
=========  ==============================================================
FREE       may be taken by a block that asks to be kept
FILLING    taken by a block at its first last-half-iteration beat, until
           the block passes its final check or its frame's first beat
           leaves the release buffer
HELD       holds a failed block's R and its row code, column code, s2 and
           s1, and the frame that reported it has left
=========  ==============================================================

A block with keep set takes the FREE buffer of lowest index in the cycle of
its first last-half-iteration beat and writes its R into it as it streams.
If no buffer is FREE, the block is not kept. At the final check a taken
buffer returns to FREE if the block passed, and otherwise stays FILLING
with the block's codes and shortenings as its header. When the failed
block's frame starts in the release buffer, the buffer becomes HELD if the
first beat is pushed into the output FIFO, and FREE if the frame is dropped
whole (section 8.6), because the host never learns its index. A buffer
becomes HELD only once its index has been reported, so a host cannot
release or combine a buffer that a later block owns.

Decisions at a block start read the buffer states as they were at the end
of the cycle before. Every state change of this section takes effect at the
end of its cycle.

16.3 Combining
--------------

The combine request is decided in the cycle of the start-of-block beat, as
the table below gives.

=============================================  =========  ==================================
Request at the start beat                      Outcome    Decoded with
=============================================  =========  ==================================
combine = 0                                    none       R_in
combine = 1, index < NB, buffer HELD, header   combined   R_c, the combination of R_b and
equal to the block's codes and shortenings                R_in
combine = 1, index < NB, buffer FREE or        missed     R_in, buffer unchanged
FILLING, or header different
combine = 1, index >= NB                       refused    R_in, nothing read or written
=============================================  =========  ==================================

A combined block's buffer is read along rows in step with the block's own
beats. When the block's T-th beat is accepted the buffer becomes FREE. If
the block aborts, the buffer stays HELD, so an aborted retransmission can
be sent again. The store is never written in place: a combined block that
fails again, and asks to be kept, takes a new buffer at its last
half-iteration, which can be the one it freed.

The combining rule is the configuration's ``comb_rule`` (DECODE[5]).

=========  =====  ===========================================================
Rule       Value  R_c
=========  =====  ===========================================================
sum        0      R_b + R_in saturated to -15..15
mean       1      (R_b + R_in)/2, a half rounded away from zero
=========  =====  ===========================================================

Shortened and empty lanes are +15 in R_in and in the buffer, and stay +15
under both rules, so they never flip.

16.4 Outcomes and reporting
---------------------------

The status word of the block's frame gives the combining outcome and
whether the block was kept (``m_axis_tuser[23:18]``, interface section
2.2). The events are counted and raised as follows.

=============================  ============================  ==============  ==========
Event                          Taken                         Counter         IRQ_STATUS
=============================  ============================  ==============  ==========
missed or refused              block's T-th beat accepted    COMB_MISSES     [9]
keep = 1, block failed, no     final check of the block      NOT_KEPT        [10]
buffer was taken
=============================  ============================  ==============  ==========

An aborted block is never counted as a miss and never reaches the final
check, so it is never kept.

COMB_HELD shows the HELD buffers. A write of 1 to bit b of COMB_RELEASE
frees buffer b if it is HELD and no combining read of it is in progress.
If a combining read of buffer b is in progress, the release takes effect
when the read ends: the buffer is then FREE whether the block completed or
aborted. A release that meets the start of a combining read of the same
buffer in one cycle waits for that read. If a start-of-block inside a
combining block starts a new combining read of the same buffer, a release
waiting for the first read waits for the new one as well. A release of a
FREE or FILLING buffer has no effect.

16.5 Timing
-----------

The store read adds L_COMB = B_MAX + 6 cycles between the formatter and the
first engine input for every block, combined or not (10 in the link build,
14 in the terminal build). Every engine input start moves by L_COMB:
s_k = t0 + L_FMT + L_COMB + (k-1)*(L_ENG + L_TP) in the link build and
S_p = t0 + L_FMT + L_COMB + p*K*T in the terminal build. The natural
latencies become

  L_LINK = L_FMT + L_COMB + 8*L_ENG + 8*L_TP + L_OUT
         = 2 + 10 + 8*32 + 8*520 + 194 = 4,622 cycles at N_MAX = 128,

  L_TERM = L_FMT + L_COMB + (2I - 1)*K*T + L_ENG + L_TP + L_OUT_T.

An abort reaches E1 (or pass 0 of the terminal engine) L_COMB cycles after
the formatter signals it, in step with the block's beats. The write side
adds no delay.

16.6 Store
----------

The store (``pz_comb_store``) holds the NB buffers in 16 single-port banks
behind the RAM wrapper. A buffer keeps a block on its grid, with grid row y
and grid column x as in section 2.2, and a bank word holds a 2x2 tile of it:
rows 2Y and 2Y+1 of columns 2p and 2p+1, four values of 5 bits in 20 bits.

* **Bank map.** Tile (Y, p) of buffer b sits in bank (Y + p) mod 16 at
  address b*16*B_MAX^2 + p*B_MAX + floor(Y/16). The buffer base is a power of
  two, so the address is the concatenation of b, p and floor(Y/16).
* **Writes.** A line of the last half-iteration is one grid column. Column
  2p is staged in a line buffer of B_MAX beats, and beat j of column 2p+1
  completes tiles Y = 16j to 16j+15 of pair p. These 16 tiles fall in 16
  distinct banks at one address. Completed pair-beats wait in a queue of
  B_MAX/2 + 2 entries for a write slot.
* **Reads.** A combining read takes rows 2Y and 2Y+1 of grid beat b, which
  are tiles p = 16b to 16b+15 of pair-row Y. They also fall in 16 distinct
  banks, each at its own address. Row 2Y leaves from the reorder slots
  first and row 2Y+1 follows Br beats later.
* **Time division.** The port registers load a write in cycles of one phase
  and a read in cycles of the other, so a bank is written and read on
  alternate cycles and never twice in one cycle. Each access moves 64
  values, which is 32 per cycle in each direction.

The map holds for every tile of every grid, because a pair-beat write
varies Y over 16 consecutive values at fixed p, and a read varies p over 16
consecutive values at fixed Y. Shortening only removes whole beats
from the end of a line (Br and Bc), so every code of both builds, shortened
or not, uses a subset of the tiles of the largest grid.

A combining read starts in the first read-phase cycle at or after t0 + 2,
where t0 is the cycle of the start beat, and takes one access every two
cycles in grid order. Pair-row Y, beat b is fetched at
t0 + 2 + e + 2*(Y*Br + b), with e = 0 or 1 for the phase, and reaches a
reorder slot three cycles later. Row 2Y, beat b is needed at
t0 + B_MAX + 7 + 2*Y*Br + b, the cycle before it leaves, so every fetch is
at least two cycles early and the read lead B_MAX + 6 of section 16.5 is met
for every Br. The reorder buffer holds 2*B_MAX + 4 slots of one beat, each
addressed by its due cycle modulo the slot count. A block's fetches end by
t0 + T + 1, the cycle before the next back-to-back block's first fetch.

The last fetch of a combined block reaches the banks at t0 + T + 2 at the
latest. Its buffer becomes FREE at the end of cycle t0 + T - 1, and a block
that takes it in the next cycle reaches the banks no earlier than
t0 + T + 3, so a taken buffer is never written before its last read. A
buffer is written only while FILLING, or for at most B_MAX + 8 cycles after
its block's last final beat, and it becomes HELD only when its frame starts
in the release buffer, an output transpose later. A HELD buffer, and the
buffer of a read in progress, is therefore never written. Assertions in
both modules check each of these rules.

The store's size in each build follows. Each bank is one wrapper instance
of 20-bit words, and the wrapper tiles it with the macros shown.

==============================  ==========  ==========  ==========
Quantity                        Link        Terminal    N_MAX = 64
==============================  ==========  ==========  ==========
NB                              8           4           8
Words per bank                  2,048       4,096       512
Store bits                      655,360     1,310,720   163,840
Macros per bank                 8           2           2
Macro                           256x32      2048x39     256x32
Macros in all                   128         32          32
Line buffer, queue and slots    3,912 b     6,508 b     2,608 b
==============================  ==========  ==========  ==========

The last row counts the data flops of the line buffer, the write queue and
the reorder slots. The beat delay of section 16.5 adds L_COMB - 1 stages of
one formatter beat.

16.7 Interface
--------------

``pz_comb`` has the parameters below.

==============  ===========  ==============================================
Parameter       Default      Meaning
==============  ===========  ==============================================
N_MAX           LINK_N_MAX   largest code length, B_MAX = N_MAX/32
NB              LINK_NB      buffers, at most 8
MACRO_BITS      4,096        RAM wrapper threshold for macros
==============  ===========  ==============================================

Its ports are listed below. Every input is sampled on the rising edge of
``clk``, and every output is a register except ``wr_taken``, ``wr_index``
and ``held``, which are decoded from registered state in the same cycle.

=================  ===  ========  ===============================================
Port               Dir  Width     Meaning
=================  ===  ========  ===============================================
clk                in   1         clock
rst_n              in   1         asynchronous reset, active low
blk_start          in   1         start beat accepted by the formatter
blk_seq            in   SEQ_W     sequence number of the starting block
blk_req            in   5         ``comb_req_t`` of the start beat
blk_cfg            in   struct    ``blk_cfg_t``, codes and ``comb_rule`` used
blk_done           in   1         T-th beat of the current block accepted
done_seq           in   SEQ_W     sequence number with ``blk_done``
blk_abort          in   1         current block aborted
abort_seq          in   SEQ_W     sequence number with ``blk_abort``
cur_comb           out  3         ``blk_comb_t`` of the block last started,
                                  from the cycle after its start beat
in_valid           in   1         formatter beat, FMT_LAT cycles after accept
in_sol, in_eol     in   1 each    first and last beat of a grid row
in_beat            in   BEAT_W    beat index in the row
in_r               in   32 x 5    R of the beat
in_seq             in   SEQ_W     owning block
out_valid ...      out  as in     every formatter beat, exactly L_COMB cycles
out_seq                           later, R replaced by R_c in a combined block
out_abort_valid    out  1         ``blk_abort`` delayed by L_COMB
out_abort_seq      out  SEQ_W     ``abort_seq`` delayed by L_COMB
wr_valid           in   1         beat of the last half-iteration
wr_first           in   1         first beat of a block, with ``wr_desc``
wr_desc            in   struct    ``blk_desc_t``, keep and codes used
wr_sol, wr_eol     in   1 each    first and last beat of a grid column
wr_beat            in   BEAT_W    beat index in the column
wr_r               in   32 x 5    R of the beat, lane i on grid row 32j + i
wr_taken           out  1         a buffer is taken, in the ``wr_first`` cycle
wr_index           out  3         buffer taken
chk_valid          in   1         final check of a block
chk_pass           in   1         the block passed
chk_keep           in   1         the block asked to be kept
chk_taken          in   1         ``wr_taken`` of the block
chk_index          in   3         ``wr_index`` of the block
rep_valid          in   1         a frame with status ``kept`` starts
rep_dropped        in   1         the frame is dropped whole
rep_index          in   3         its ``kept_index``
rel_valid          in   1         COMB_RELEASE write
rel_mask           in   NB        written bits with strobes applied
held               out  NB        COMB_HELD
ev_missed          out  1         pulse in the cycle after the ``blk_done`` of a
                                  missed or refused block
ev_not_kept        out  1         pulse in the cycle after the ``chk_valid`` of a
                                  failed kept block that took no buffer
=================  ===  ========  ===============================================

A block's lines arrive in column order, each as Bc beats, and one beat may
arrive in any cycle. Lines of one block or of consecutive blocks may follow
with no gap, which is a line every cycle when Bc = 1. The final check of a
taken block must come after its last beat, and its ``rep_valid`` at least
B_MAX + 8 cycles after that beat, so that the block's queued writes are
done before the buffer is HELD.

Two cases that section 16.2 leaves open are resolved as follows. A release
of buffer b in the cycle in which a combining read of b starts waits for
that read to end. When a start-of-block inside a combining block combines
the same buffer again, its read continues the old one, and a release that
is waiting carries over to the new read.

16.8 Proof
----------

The combining unit is proved in three parts at small sizes, and the parts
compose through the store's read contract. Each part is a run that
``make formal`` starts, and each property also runs as a concurrent
assertion in simulation.

The store map is the one that the proofs check. Symbol (row y, position x)
of buffer b sits in bank (y + 2*floor(x/2)) mod 32, in word
b*16*B_MAX^2 + floor(x/2)*B_MAX + floor(y/32) of that bank, in the low half
of the word for even x. For a fixed bank, (floor(x/2), floor(y/32)) fixes
y mod 32, so the map is a bijection of every buffer's grid onto the banks'
words and halves, and no symbol can be lost or duplicated by the map itself.

The store run (``comb_store``) takes ``pz_comb_store`` alone, with the banks
cut out so that their read data is free. Writes reach the banks only in
cycles of one phase and reads only in the other, and neither side's timing
reads the other's state, so each task drives one side. The write and
address tasks run at N_MAX = 32 with two buffers, at 128 with NB = 8 (link)
and at 256 with NB = 4 (terminal).

* Write task. Column lines of every shape Bc and Br up to B_MAX arrive with
  their beats back to back inside a block, and with gaps free between
  blocks. Every symbol is zero except one tracked symbol of a kept block,
  chosen freely. It must be written once, within B_MAX + 2*(B_MAX/2 + 2) + 2
  cycles of its arrival, to the bank, word and half of the map, and every
  other bank write must carry zeros. The write queue must never overflow,
  and no read may be issued in a cycle that pops the queue. Invariants tie
  the staging, the queue and the tracked symbol to the harness, and bound
  the queue count by the position in the line. With h = ceil(B_MAX/2), and
  with f = 1 in a cycle that can pop and 0 otherwise, the count is at most
  h + f between blocks, h + f - floor((j + f)/2) at beat j of an even line
  and h - floor((Bc - j - f)/2) at beat j of an odd line. It never exceeds
  h + 1 (5 at N_MAX = 256), within the B_MAX/2 + 2 entries of section 16.6.
  The three write tasks are unbounded proofs, and with the address tasks
  they cover the bank map at the sizes of both builds.
* Address task. Reads start for every shape, at least one block time apart
  or in the cycle after an abort. Every access must come in the read phase,
  one every two cycles from the first after the start, with bank pair m
  addressing the word of row pair r and column pair 16*b + ((m - r) mod 16)
  for beat b, and with the due slot of the access's first row at
  LEAD + 2*r*Br after the start on the slot counter (LEAD = B_MAX + 6).
* Data task. The banks return zero in every word but one, chosen freely,
  which holds a free value in one half. Beat q of the read must be on the
  store's output exactly LEAD + q cycles after the start, with that value
  in lane x mod 32 of beat y*Br + floor(x/32) and zero everywhere else.

The unit run (``comb_unit``) takes ``pz_comb`` at N_MAX = 32 with two
buffers and the store cut out, so that the store's read data is free. A
reference of sections 16.2 to 16.4 in the harness follows every buffer. The
taken buffer and index, the outcome of every start, COMB_HELD, the state and
header of every buffer and both event pulses (one cycle after their events)
must equal the reference. The store read must be started in the cycle after
a combining start, for the requested buffer with the grid of the block's
codes, and cancelled in the cycle after any abort. Every beat must leave as
R_c of the block's rule, from the store's data in the cycle before and the
block's own beat, if its block combined, and unchanged otherwise. One lane,
chosen freely, carries data and the others are zero, since every lane is
combined alike. The final check and the report arrive in order, as the
output stage gives them.

The lead run (``lat_comb``, part C of section 6.4) takes the whole unit at
N_MAX = 32 with two buffers. Every beat and every abort must leave exactly
L_COMB cycles after it came in, with its framing and sequence number,
whatever the requests, the write side, the final check, the report and the
releases do.

The parts compose as follows. The unit takes only a FREE buffer for a kept
block, and the write task places every symbol of that block at its place in
the map. A buffer is read only while HELD, and it is taken again only after
it is FREE, so its words are not written between the fill and the read. The
address and data tasks return the word at the map place of each
(row, position) of the block's grid as beat q at LEAD + q cycles after the
read start, and the unit starts that read one cycle after the start beat
and combines it with the block's own beat q. A combined beat therefore holds
R_c of the R kept for its own buffer, row and position.

The runs are listed below with their time as ``make formal`` runs them, on
a shared machine of 8 cores at a load average of about 30. Every run uses
the smtbmc engine with Bitwuzla. Yices had not finished the induction step
of ``write_n256`` after seven minutes, and took about twice the time of
Bitwuzla or more on the other tasks. The times below were taken with Yices
on every task but ``write_n256`` and ``lat_comb``, and README, section 3.2,
gives those of the last CI run.

==========  ==========  =====  ==  =====  =====  =========  ========  =====================
Run         Task        N_MAX  NB  Mode   Depth  Wall       CPU       Held fixed or narrowed
==========  ==========  =====  ==  =====  =====  =========  ========  =====================
comb_store  write_n32   32     2   prove  4      40 s       30 s      banks cut, one symbol
comb_store  write_n128  128    8   prove  4      112 s      98 s      banks cut, one symbol
comb_store  write_n256  256    4   prove  4      142 s      122 s     banks cut, one symbol
comb_store  addr_n32    32     2   prove  4      12 s       7 s       banks cut
comb_store  addr_n128   128    8   prove  4      29 s       16 s      banks cut
comb_store  addr_n256   256    4   prove  4      77 s       67 s      banks cut
comb_store  data_n32    32     2   bmc    16     153 s      64 s      banks cut, one word
comb_unit               32     2   bmc    20     271 s      161 s     store cut, one lane
lat_comb                32     2   prove  10     13 s       6 s       none
==========  ==========  =====  ==  =====  =====  =========  ========  =====================

The bounded runs cover the following. In ``comb_unit`` a block can be taken
in cycle 1, checked and reported by cycle 3 and combined from cycle 4, so
the bound holds the whole life of a kept buffer and the first seven beats
of its combined block, with every release, abort and restart that fits
between. In ``data_n32`` a read started in cycle 1 has its beats 0 to 7
due by cycle 16, which covers rows 0 to 7 of a 32-by-32 grid in both slot
phases, but not the reuse of a slot by a later row.

Each run was seen to fail on a fault planted in a copy of its unit. The
write task failed on a bank rotation of the wrong sign, the address task at
N_MAX = 128 on column pair (m + r) mod 16 in place of (m - r) mod 16, and
the unit run on the two combining rules swapped (cycle 14). The write task
at N_MAX = 128 failed on a bank rotation that adds the beat to the column
pair. The beat is always 0 at N_MAX = 32, so ``write_n32`` passes on this
fault. The store faults are found by the induction step, because the depth
of 4 does not reach the first write or the second row pair from reset. In
bmc mode the rotation fault also fails from reset, on the queue invariant
in cycle 6, and on the bank map itself in cycle 8 when the invariants are
left out.

The following are in no proof and are checked in simulation only: the
reorder slots past the first eight beats and at the larger sizes, the RAM
wrapper and its macros, and write streams with gaps inside a block. The
checker ``pz_comb_chk``, bound into ``pz_comb``, holds every property above
as a concurrent assertion: the lead of every beat and abort,
the read-back of every lane of every combined beat against a copy of the
store that it fills from the write side, the taken buffer, the outcome,
COMB_HELD and the event pulses. The beats of an aborted block that are
still in flight when the abort comes are not checked, because the abort
cancels the store read and E1 drops those beats with the block.

17 Double-error-correcting components
======================================

17.1 Codes
----------

The double-error-correcting components are extended BCH codes of designed
distance 6, eBCH(n, k) with n = 2^m and k = n - 2m - 1. The generator
polynomial g(x) = m1(x)*m3(x) has degree 2m, where m1(x) is the field
polynomial of section 2.1 and m3(x) is the minimal polynomial of a^3. A code
is named by m and its correcting power t (1 or 2), and its index is
4*(t - 1) + m - 5, so the t = 1 codes keep indices 0 to 3. The four new
codes are listed below, with g(x) written with bit i for x^i.

=====  ====  ==========  ==========
Code   m     (n, k)      g(x)
=====  ====  ==========  ==========
4      5     (32, 21)    0x769
5      6     (64, 51)    0x1927
6      7     (128, 113)  0x547D
7      8     (256, 239)  0x16F63
=====  ====  ==========  ==========

Positions keep the layout of section 2.1. Positions 0 to k-1 hold
information, k to n-2 the 2m BCH parity bits and n-1 the overall parity.
Position k+i holds the coefficient of x^(2m-1-i) in the remainder of the
information polynomial times x^(2m) divided by g(x). The row and column
codes are chosen independently, so a t = 1 code may be paired with a t = 2
code, and each has its own shortening 0 <= s <= k-1. Shortening and the
block grid follow sections 2.2 and 3.

17.2 Syndromes
--------------

A t = 2 line has a second syndrome. The column of H3 for position j is

* h3(j) = a^(3(n-2-j)) for 0 <= j <= n-2,
* h3(n-1) = 0,

and S3 is the XOR of h3(j) over every j with y_j = 1. A word of a t = 2
code is a codeword when S = 0, S3 = 0 and Q = 0. In this section S is
written S1.

17.3 Half-iteration steps
-------------------------

Steps 1 to 3 and 7 to 11 of section 4 hold for a t = 2 line as written.
Step 4 also forms ``S3_t = S3 xor (XOR of h3(LRPi), i in t)``. Step 5 is
replaced by the case table below, in which
``c = S3_t * S1_t^-3 + 1`` for S1_t not 0. The position of a nonzero field
element X is n-2-log_a(X), which always lies in 0 to n-2.

=============================  ======  ==================================
S1_t, S3_t                     Q_t     Corrections (slot 0, slot 1)
=============================  ======  ==================================
S1_t = 0, S3_t = 0             0       none, the test word is a codeword
S1_t = 0, S3_t = 0             1       n-1
S1_t not 0, c = 0              1       position of X = S1_t
S1_t not 0, c = 0              0       position of X = S1_t, then n-1
S1_t not 0, c not 0, trace 0   0       positions of X1 = S1_t*z and
                                       X2 = X1 + S1_t
S1_t not 0, c not 0, trace 0   1       rejected
S1_t not 0, c of trace 1       any     rejected
S1_t = 0, S3_t not 0           any     rejected
=============================  ======  ==================================

In the two-error case, z is the root of z^2 + z = c whose bit 0 is clear.
The two roots of the equation differ by 1, so exactly one of them qualifies,
and the slot order is fixed by it. A pattern is rejected when either of
its corrections is at a shortened position (below s), which includes every
position below the grid.

Step 6 applies to each correction in slot order. A correction at an LRP
that the pattern flips removes that flip, a correction at an LRP that it
does not flip adds one, and any other correction is an extra flipped
position. The candidate therefore differs from y in at most six positions,
and its metric, the sum of mag over them, is at most 378, which fits the
9-bit metric of section 2.3.

Steps 8 and 9 are unchanged in definition. The positions that can carry a
measured gap are the four LRPs and the correction positions of the valid
patterns, at most 4 + 2P = 36 a line, n-1 among them. Under the simplified
rule, F_j = gamma on every position when the line has S1 = 0, S3 = 0 and
Q = 0. Two patterns that yield the same candidate have equal flip sets, so
they never compete with each other under either rule.

17.4 Field tables
-----------------

The field arithmetic of the case table is done with the tables below, one
set for each m, selected by the line's code. They are written by the table
generator ``rtl/gen/gen_tpd_roms.py``, which checks every entry against the
galois library before it writes them, and each generated file says so.

======================  ============  ================================================
Table                   Entries       Contents
======================  ============  ================================================
``pz_tpd_h3col_rom``    n             h3(j) of every position
``pz_tpd_invcube_rom``  2^m           S1^-3, and 0 for S1 = 0
``pz_tpd_root_rom``     2^m           z of bit 0 clear with z^2 + z = c, and a trace-1
                                      flag for the c that have no root (root 0)
``pz_tpd_locate_rom``   2^m           n-2-log_a(X), shared with the t = 1 codes
``pz_bch2_pkg``         4 constants   g(x) of each m, 17 bits with the x^(2m) term
======================  ============  ================================================

The root table is built by enumeration: for every z with bit 0 clear,
root[z^2 + z] = z, and the entries never written are the trace-1 flags. The
generator checks z^2 + z = c and the trace of c on every entry, the
inverse cube by S1^-3 * S1^3 = 1, h3 against a^(3(n-2-j)), the locate table
against the field log, and g(x) and k against the galois BCH code of
designed distance 5. The locate table serves X1 and X2 as it serves the
t = 1 syndrome, so no further log table is needed.

17.5 Component hard decoder
---------------------------

Pattern 0, which flips no LRP, is the component hard decoder. It equals BCH
decoding of positions s to n-2 of the binary code followed by the parity
rule: after e corrections in positions s to n-2, position n-1 is flipped
when the received parity plus e is odd. The word is rejected when that makes
more than two corrections, or when the BCH decoder fails, which includes a
correction on a shortened position. The model is checked against the galois
library's BCH decoder by this rule.

17.6 Model accuracy
-------------------

The floating-point Chase-Pyndiah model, against which the fixed-point model
is measured, runs the search, decision and reliability steps of section 17.3
on real values, with no rounding and no saturation. Given the R' that a
fixed-point engine formed, in units of the quantizer step, it gives the same
candidates, metrics, decision and F, and the same W wherever the fixed-point
F and W are not saturated. This was checked on every half-iteration of
eight noisy (64,51)^2 blocks for each rule, with and without shortening.
The two models therefore differ only in the quantization of R, the
saturation of R', W and F, the scaling of W below and the schedule.

For the t = 2 codes the floating-point model scales W to unit mean magnitude
before it is weighted. In every half-iteration from the second on, W is
divided by the mean of \|W| over the transmitted positions of the block.
F and W are formed before the scaling, so beta is in units of the symbol
amplitude, while alpha weights a W of unit mean magnitude. The t = 1 codes
are measured without the scaling, with alpha 0, 0.25 and then 0.5 and beta
0.85, 1.25 and then 1.5. The fixed-point model keeps the reset values of
alpha, beta and gamma for both.

The t = 2 schedule rises linearly over the half-iterations. Alpha is 0 in
the first half-iteration and runs from a first value in the second to a last
value in the eighth, and beta runs from a first value in the first to a last
value in the eighth. The four end values (0.15, 0.25, 0.7 and 2.0) were
chosen by the sweep described below, and give the following schedule.

==============  ====  =====  =====  =====  =====  =====  =====  =====
Half-iteration  1     2      3      4      5      6      7      8
==============  ====  =====  =====  =====  =====  =====  =====  =====
alpha           0     0.150  0.167  0.183  0.200  0.217  0.233  0.250
beta            0.70  0.886  1.071  1.257  1.443  1.629  1.814  2.000
==============  ====  =====  =====  =====  =====  =====  =====  =====

The sweep decodes (64,51)^2 at the five Eb/N0 of the curve below, with
1,000 blocks a point, under the conditions of the accuracy target. Every
setting and the fixed-point model decode the same blocks, which are drawn
from seeds of their own, so the blocks of ``make accuracy`` take no part in
the choice. The grid holds every combination of the end values in the table
below, 81 settings.

===========================  ==================
End value                    Values swept
===========================  ==================
alpha, half-iteration 2      0.1, 0.15, 0.2
alpha, half-iteration 8      0.25, 0.3, 0.35
beta, half-iteration 1       0.55, 0.7, 0.85
beta, half-iteration 8       2.0, 2.25, 2.5
===========================  ==================

A setting scores the largest ratio, over the five points, of its decoded
information bits in error plus one to those of the fixed-point model plus
one. The lowest score is chosen, and a tie goes to the fewest errors over
all points. The choice is therefore the setting that leads the fixed-point
model most at its own worst point. ``python3 dv/model/accuracy.py --sweep
--jobs 2`` reruns the sweep, prints the errors of every setting, and fails
when its choice is not the schedule of the model. It took 1,334 s in two
processes on a shared machine. The best five settings are given below, in
bit errors out of 2,601,000 a point.

===========  =======  ======  ======  =======  =======  =======  =======  =======  =====
Alpha 2      Alpha 8  Beta 1  Beta 8  2.00 dB  2.25 dB  2.50 dB  2.75 dB  3.00 dB  Score
===========  =======  ======  ======  =======  =======  =======  =======  =======  =====
fixed-point                           136,676  45,423   5,270    227      18
0.15         0.25     0.7     2.0     120,019  35,763   3,665    90       5        0.878
0.15         0.25     0.55    2.0     121,002  35,958   3,590    100      6        0.885
0.15         0.25     0.85    2.0     121,993  37,387   4,004    110      0        0.893
0.15         0.3      0.7     2.25    122,973  35,895   3,904    162      0        0.900
0.15         0.25     0.55    2.25    122,985  39,334   4,461    112      0        0.900
===========  =======  ======  ======  =======  =======  =======  =======  =======  =====

Of the 81 settings, 29 have no more errors than the fixed-point model at
any point. Where the last alpha is large for the last beta, the error count
rises with the Eb/N0 above 2.5 dB. Alpha 0.15 to 0.35 with beta 0.7 to 2.0,
for example, gives 10,201, 14,945 and 22,121 bits in error at 2.5, 2.75 and
3.0 dB.

``make accuracy`` measures (64,51)^2 under the conditions of the accuracy
target (16 patterns, four iterations, QPSK over AWGN, 2,000 blocks a point)
and checks the gap at BER 1e-3 against the same 0.25 dB. Its two curves are
given below.

==============  ===========  ===========
Eb/N0 (dB)      Floating     Fixed
==============  ===========  ===========
2.00            4.69e-2      5.30e-2
2.25            1.43e-2      1.77e-2
2.50            1.21e-3      1.70e-3
2.75            2.86e-5      6.34e-5
3.00            1.92e-6      1.10e-5
==============  ===========  ===========

BER 1e-3 is crossed at 2.513 dB in floating point and at 2.540 dB in fixed
point, a gap of 0.028 dB. The floating-point model has the lower error rate
at every point.

17.7 Shared definitions and interfaces
--------------------------------------

Both builds hold the t = 2 codes of their sizes: the link build the six codes
with n <= 128, the terminal build all eight, and the reduced tops the codes
with n <= N_MAX. A commit that names a code larger than N_MAX is refused, of
either t, as in section 9.2.

**Configuration.** ``code_cfg_t`` holds ``t_m1`` (t - 1), ``code`` (the size,
m - 5, as ``code_t`` of section 2.1) and ``short_len``. The code index of
section 17.1 is the concatenation ``{t_m1, code}``, and it is the value of the
3-bit code fields of the CODE and ENC_CODE registers (bits [2:0] for the row
code and [18:16] for the column code, bit 2 and 18 being t - 1). ``code_k``
takes ``t_m1`` as well as the size. The line context ``eng_ctx_t`` carries
``t_m1`` beside ``code``.

**Candidates.** ``cand_t`` holds two correction slots: slot 0 holds X, X1 or
n-1 alone, slot 1 holds X2 or the n-1 that follows X. A correction that falls
on an LRP is folded into ``lrp_flip`` (it removes or adds that flip) and
leaves its slot's ``extra`` bit clear. A t = 1 line never sets slot 1.
``rel_dec_t`` holds 2P correction entries, entry 2p + i for slot i of
pattern p, beside the four LRP entries. ``rel_line_t.syn_zero`` is set when
S1, S3 (for a t = 2 line) and the parity are zero.

**Locator.** ``pz_tpd_locator`` decodes one pattern's syndromes. It takes the
code (``code``, ``t_m1``), the shortening s, S1 and S3 (M_MAX bits each, the
bits above m zero) and the parity Q, and gives LOC_LAT cycles later (pipeline
registers only, no valid and no reset) ``ok`` (the pattern has a candidate)
and, for each slot i, ``corr_on[i]`` and ``corr_pos[i]``, a code position.
A t = 1 code ignores S3 and follows step 5 of section 4. A correction at a
position below s rejects the pattern. pz_tp_dec holds one locator for each
pattern. LOC_LAT is 6.

**Timing.** The pattern decoder's depth TPD_LAT is 10 cycles for every code
of either t (6 before), so L_ENG = B_MAX + 28 (B_MAX + 24 before): 29, 30, 32
and 36 cycles at N_MAX = 32, 64, 128 and 256. Every figure derived from
L_ENG is listed in section 17.8 and rechecked at every N_MAX.

17.8 Figures derived from L_ENG
-------------------------------

The longer pattern decoder adds four cycles to L_ENG at every N_MAX and for
every code of either t, so the engine latency stays one build constant and
no block slips at a change between a t = 1 and a t = 2 code. Every figure
and contract that takes L_ENG is listed below with its value at each N_MAX.
The link build is built at N_MAX = 32, 64 and 128, and the terminal build
at 64 and 256. The other sizes are given because the units elaborate there
and the sequencer tests run there. Figures marked L_OUT contain the output
lead of section 8.5 and move with it, and no other figure does.

=======================================  =======  =======  =======  =======  ======
Figure                                   32       64       128      256      Rule
=======================================  =======  =======  =======  =======  ======
L_ENG = B_MAX + 28                       29       30       32       36
L_LINK (section 6.2), L_OUT              602      1,434    4,622    none     <= 5,000
                                                                             at 128
TOTAL, LATENCY, ACTIVE_TOTAL at reset,   0x25A    0x59A    0x120E   none
link build, L_OUT
L_TERM without (2I - 1)*K*T              119      272      758      2,508
(section 13.3), L_OUT
LATENCY at reset, terminal build         791      944      1,430    3,180
((32,26)^2, I = 4), L_OUT
descriptor store depth (section 6.3),    52       78       178      none
L_OUT
cycles a store reader's holder is full   21       21       21       none     >= 1
before it fires (section 6.3)
L_ENG + 8 (section 13.2)                 37       38       40       44       33 to 64
K at T = 32 and at T >= 64               3, 2     3, 2     3, 2     3, 2
K*T - L_ENG - (T + 8), least over T      27       26       24       20       >= 0
terminal read delay d at T_MAX           62       220      984      4,048
(section 7.1)
d above the least read delay, least      29       26       20       8        >= 0
over T and shape
K*T - L_ENG + T at T_MAX (section 13.7)  99       354      1,504    6,108
terminal transpose DEPTH                 256      256      768      3,072    > half
                                                                             the span
L_FMT + L_COMB + L_ENG (section 13.7)    38       40       44       52       <= 96
first-output holders, link stage and     2        2        2        2        L_ENG
terminal sequencer                                                           < 64
=======================================  =======  =======  =======  =======  ======

The following figures do not take L_ENG and are unchanged: the link
transpose depth and read delay (section 7.2), which follow from L_TP, the
release buffer and block queue sizes of both builds (section 8.7), which
follow from L_OUT, L_TP, P_MAX and T_MAX, the spread of L_TERM (61,344
cycles, in which L_ENG cancels) and P_MAX.

The proofs of section 6.4 take L_ENG and the figures derived from it from
the package. Every latency run of that section was made at N_MAX = 32 with
L_ENG = 29 and passed at the depth of its table. Only lat_engine follows a
beat through an engine, and its induction closes at 30 steps, one past
L_ENG. The other inductions close within 8 steps, because none of them
reaches back over an engine latency. The assertions that take L_ENG read it
from the package as well: the stage timing of ``pz_iter_seq``
(``a_stage_start``, ``a_out_held``, ``a_desc_with_e8``), the first-output
checks of ``pz_seq_stage`` (``a_sob_due``, ``a_sob_time``) and the checkers
``pz_lat_seq_chk``, ``pz_lat_pass_chk`` and ``pz_lat_top_chk`` of section
6.4.

17.9 Locator proof
------------------

``pz_tpd_locator`` is proved against the field at every m, with its own
N_MAX at 256. The harness builds each field from its polynomial of section
2.1 and computes h1(j) and h3(j) of a position itself, so no table of the
design enters the check. The code's t, the shortening s (below k), S1, S3
(zero above bit m-1) and the parity are free in every cycle. For each
request the locator must give, LOC_LAT cycles later, one of two answers.

* It rejects the request, or it returns at most t distinct positions, none
  below s, whose flip gives exactly the S1, the S3 (at t = 2) and the
  parity asked.
* For every error of weight 0 to t at distinct positions at or above s,
  n-1 included, whose syndromes and parity are asked, it returns exactly
  those positions. An error of weight t + 1 is rejected.

Every register of the locator loads from the stage before in every cycle
and none feeds back, so each output is a function of the request LOC_LAT
cycles earlier and of nothing else. The harness keeps that request in a
delay line of its own and checks the outputs from cycle LOC_LAT + 1 on, one
cycle after the pipeline first fills. The base case of the k-induction then
checks nothing, and the solver meets the locator once, in the induction
step, which closes at depth LOC_LAT + 1 = 7. The locator has no reset and
starts from a free state, so the outputs checked are every output it can
give, and the result holds in every cycle of every run. For the same reason
a fault appears as an induction counterexample (status UNKNOWN), and that
trace is a real run. The properties are immediate assertions, which hold in
the step they read. The tables are mapped to logic before the proof, so the
induction reads the tables that the base case reads.

The tasks m5 to m8 check the first property and the location of every error
of weight 0 to t. The reject tasks check the rejection of every error of
weight t + 1. At t = 2 the rejection rests on one fact of the field, which
the lemma task of each m proves on its own: three distinct positions never
have S3 = S1^3, because

   (a + b + c)^3 + a^3 + b^3 + c^3 = (a + b)(b + c)(c + a)

is nonzero for distinct a, b and c (position n-1 gives the value 0). The
reject task assumes the lemma for its free error, so the solver needs only
the locator's rejection of an odd parity with S3 != S1^3. The lemma reads
no register, so one step of bounded model checking covers every input. The
reject and lemma tasks take the error's positions in increasing order,
which loses no error, because its syndromes do not depend on the order.
Every case of the rejection is therefore covered: the lemma holds for
every three distinct positions, and the reject task checks the locator on
every error whose syndromes the lemma allows.

Every run uses the smtbmc engine with the Bitwuzla solver. The table
gives each run's CPU time in ``make formal`` on two cores beside other work,
211 s in all, and that of m8_lemma in ``make formal-long``.

==============  ===  =====  ======  =========
Task            m    Mode   Depth   CPU (s)
==============  ===  =====  ======  =========
m5              5    prove  7       8
m6              6    prove  7       11
m7              7    prove  7       27
m8              8    prove  7       104
m5_reject       5    prove  7       6
m6_reject       6    prove  7       6
m7_reject       7    prove  7       8
m8_reject       8    prove  7       11
m5_lemma        5    bmc    1       1
m6_lemma        6    bmc    1       3
m7_lemma        7    bmc    1       26
m8_lemma        8    bmc    1       322
==============  ===  =====  ======  =========

The m8_lemma task takes too long for every change and runs in
``make formal-long``. It reads only the field polynomial of section 2.1, so
it must be run again only when that polynomial changes. The runs were seen
to fail on faults planted in a copy of the locator or of the harness: the
trace-1 flag ignored (m6), the shortening check one position off (m6), a
t = 1 pattern taken whatever its syndrome (m5), a single error with odd
parity given a second correction at n-1 (m6), the parity ignored in the two-error
case (m6_reject), a t = 1 pattern taken on even parity in place of odd
(m5_reject), and the lemma stated without distinct positions (m5_lemma).

18 Early termination
====================

18.1 Operation
--------------

The terminal build stops decoding a block once its decisions form a product
codeword, and runs the passes that remain as bypass passes. The slot grid,
K, the input ready, the pass schedule and every latency formula of section
13 are unchanged. A terminated block keeps its slots and leaves at t0 +
L_TERM, or t0 + L_TOTAL, so no other block moves and throughput stays
32/(2I). The link build has no early termination.

Termination is off after reset. With it on, a block terminates after
iteration i (the column pass 2i - 1) when i < I, i >= ET_MIN and the
decisions of that pass pass the check of section 8.1. Every later pass of
the block (2i to 2I - 1) is a bypass pass. The last pass still feeds the
output stage, with the decisions of iteration i, so the output stage's own
final check runs again and passes, soft combining takes R as before, and
the output frame has the layout of section 8.2.

18.2 Stopping rule
------------------

A second instance of the final check (``pz_out_check``) in the terminal top
takes the engine output beats of every column pass 2i - 1 with i < I that is
not a bypass pass. It tests every column syndrome as the column streams out
and every row syndrome accumulated over the columns, for the block's codes
of either t, and gives one result per pass, carrying ``et_info_t``
(the block's sequencer entry and i). The output stage's instance never sees
these passes. The sequencer marks them from the holder that gives a pass's
first output beat, so ``et_first`` and ``et_route`` leave the registers of
``tp_wr_sob`` and ``out_to_stage`` in the same cycles. It sets the entry's
terminated flag and its iteration count in the cycle after a passing
result, when termination is enabled and i >= ET_MIN. A result for an entry
that holds no block or has already terminated is ignored.

The next pass of the block takes its bypass bit from the entry when its
framing reaches the engine side, one cycle before its first beat enters the
engine at S_(2i) = S_(2i-1) + K*T. The pass's last output beat leaves at
S_(2i-1) + L_ENG + T - 1 and the result reaches the entry CHK_LAT + 1
cycles later, CHK_LAT = 3 being the check's depth from a block's last beat
to its result. The slack is therefore

  K*T - L_ENG - T - CHK_LAT - 2,

which is smallest at T = 32 (K = 3) and T = 64 (K = 2), where it is 23
cycles at N_MAX = 256 (L_ENG = 36) and 29 cycles at N_MAX = 64
(L_ENG = 30). It grows with T above 64. L_ENG is B_MAX + 28 for codes of
either t (section 17.7), so one bound covers both. The sequencer awaits a
result for an entry from the first output beat of its checked pass until
the next pass of the block takes its bypass bit, and asserts that every
result falls in that window, names the iteration awaited and names a
valid, unterminated entry with 1 <= i < I. A result that never arrives is
not flagged there, and the block then runs on.

18.3 Transpose word
-------------------

The terminal build's transpose symbol holds R, W and the decision D of the
pass that wrote it, {R, W, D} in 12 bits with D in bit 0, so a word of two
symbols is 24 bits and still fits one column of 2048x39 macros. Every pass
writes D beside W, because a pass cannot know whether its check will pass.
Pass 0 takes D = 0 from the combining store. The link build keeps its
11-bit symbol.

18.4 Engine bypass
------------------

A line whose context has ``bypass`` set is a bypass line. The engine gives
each of its beats exactly L_ENG cycles after taking it, as for any line,
with R unchanged, D equal to the beat's input D, W = 0 and soft value 0,
except that shortened lanes and void lines keep W = +31 and soft value +63
with D = 0, as section 4 requires. The selector, the pattern decoder and
the reliability unit take no line from a bypass line. Their inputs (the
scan point, the line record and the side pipes) are held at their last
values and only their valid bits are cleared, so their stage registers
keep loading every cycle, reload the same values and do not toggle, and the
selector proof's argument of section 5.5 still holds. Bypass beats take a
short path around the reliability unit's last stages and join the engine's
output register. The engine asserts that a bypass line presents no valid
line to the three units.

A bypass beat carries its input D through the input registers and then in
the y field of the line buffer, in place of the hard decision. R takes its
usual path. The line buffer's mags and the unit inputs are held as the
following table gives, by the age of the beat (section 5.2).

==============  ===========================================  ==========================================
Age             Bypass beat                                  Held
==============  ===========================================  ==========================================
1 and 2         D registered beside R                        none
3               D written as y, the mags of the beat ahead   mags of the line buffer
                repeated
6               framing only                                 the selector's sol, eol, beat and
                                                             shortened lanes (a copy loaded at age 5),
                                                             the line record's first stage, the
                                                             syndrome accumulators
L_ENG - 2       leaves the last line buffer stage            the beat of ``pz_rel`` (a copy loaded at
                                                             age L_ENG - 3)
L_ENG - 1       bypass register in ``pz_rel``: R, D, sol,    ``pz_rel`` O2 stage, which reloads the
                eol, beat, seq and the fixed lanes           held beat
L_ENG           output register, W and the soft value        none
                formed from the fixed lanes
==============  ===========================================  ==========================================

Each copy loads in the cycle before the age it serves and keeps its value
when the beat it would take is a bypass beat, so no hold multiplexer sits in
front of a unit. The alignment stage, the side pipes and the pattern
decoder take no valid line, and their data settle on the last decoded
line's values within their depth. The line scan's syndrome logic still
switches on D, although its accumulators hold.

A bypass line is framed like any other. When its eol beat closes it at the
line scan, a mark is set on its sol beat, which is beats_m1 stages further
on, and the mark moves with the beat to age L_ENG - 2, where it lets the
line out. A bypass line cut short by a new sol, or beats that follow no
sol, therefore leave no beat. An abort drops bypass beats of its sequence
in every stage, the bypass register included. The engine asserts that
every bypass beat leaves with its R, its D and the W and soft value of its
fixed lanes, that the three units see a line only at the sol beat of a
decoded line, and that their held inputs do not change while a bypass beat
passes.

18.5 Sequencer and output
-------------------------

Each sequencer entry holds a terminated flag and the iterations the block
ran, I until it terminates and i after. The flag and the count clear when
the entry is taken at a start-of-block. They are held beside the entries,
and no register of the schedule reads them. The sequencer marks the engine
framing of every later pass of a terminated block with ``eng_ctx.bypass``,
on every beat of the pass. The bit is taken from the entry in the cycle
before the pass's first engine input beat, when its framing loads on the
engine side, and not when the s_axis side schedules the pass L_COMB cycles
earlier. ``ev_et_bypass`` is high in the cycle of that first beat, and
``ev_et_term`` in the cycle after the terminating result, once per block.
The count leaves on ``desc_iters`` with the descriptor. Every other output
of the sequencer is the same, cycle by cycle, with termination enabled or
tied off, and a terminated block keeps its slots, which the proof of
section 18.8 holds.

The status word keeps its layout, and ``m_axis_tuser`` widens by the
iterations field to 101 bits, bits 100 to 97 holding the iterations run on
the first beat and zero elsewhere. The link build gives 4 there, its fixed
iteration count.

18.6 Configuration and counters
-------------------------------

``pz_cfg_t`` holds ``et_enable`` and ``et_min``, in DECODE bits 20 and
27 to 24 of the terminal build, committed like every terminal field after
the drain of section 13.6. Both reset to enable 0 and ET_MIN = 1. A COMMIT
with ``et_enable`` set and ET_MIN of 0 or above 8 is refused. The link
build reads both fields as zero and ignores writes. Two counters of the
terminal build count blocks terminated early (ET_BLOCKS, at the passing
result that terminates a block) and bypass passes (ET_BYPASSES, at the
first engine input beat of each bypass pass). Both reset to zero and clear
on any write, like the other counters.

18.7 Unit interfaces
--------------------

The shared definitions of ``pz_pkg`` are listed below.

=====================  ======================================================
Definition             Contents
=====================  ======================================================
``pz_cfg_t``           ``et_enable`` and ``et_min`` (ITER_W bits)
``eng_ctx_t``          ``bypass``, valid on every beat of a line
``eng_req_t``          ``d``, the input decision of each lane (the previous
                       pass's D read from the transpose memory, zero on
                       pass 0 and in the link build)
``et_info_t``          ``entry`` (ET_ENTRY_W = 2 bits) and ``iteration``
``LINK_ITER``          4, the iterations field of the link build
``M_USER_W``           101
=====================  ======================================================

``pz_term_seq`` gains the ports below. Every output is driven from
registers.

==================  ===  =====================================================
Port                Dir  Meaning
==================  ===  =====================================================
et_first            out  first output beat of a column pass 2i - 1, i < I,
                         that is not a bypass pass, with ``et_info``
et_route            out  the engine output beat belongs to such a pass
et_info             out  ``et_info_t`` of that pass
et_valid            in   a check result, with ``et_pass`` and ``et_result``
                         (``et_info_t``) from the second final check
desc_iters          out  iterations run, with ``desc_valid``
ev_et_term          out  a block terminated
ev_et_bypass        out  a bypass pass's first beat enters the engine
==================  ===  =====================================================

``pz_out_stage`` takes ``desc_iters`` (ITER_W bits) with the descriptor and
carries it to the first beat of the frame. ``pz_regs`` takes ``ev_et_term``
and ``ev_et_bypass``.

18.8 Proofs
-----------

The lat_et run takes two copies of ``pz_term_seq`` at N_MAX = 32 and
ITER_MAX = 8. Both take the same block starts at open slots, block ends,
aborts, commit waits, output idle flags and configurations, with I from 1
to 8, t and the shortenings free, and the tag, due cycle and combining
fields free. Copy A has ``et_valid`` tied low. Copy B takes check results
of any entry, iteration and outcome in any cycle, and its own
``et_enable`` and ET_MIN with every configuration. Every output of section
15.9 but ``eng_ctx.bypass`` and the ports of section 18.7 must be equal in
the two copies in every cycle. The invariant beside the property is that
every register of the schedule agrees in the two copies, the configuration
registers apart from their termination fields. Registers without reset
are assumed to power up alike in both copies, so that only the termination
inputs tell them apart. The induction closes at 2 steps (1 fails), so the
result holds for any number of blocks. A cover task reaches a terminated
block in copy B at step 6. The unit testbench runs the same comparison as
a concurrent assertion against a second instance with ``et_valid`` tied
low, in Verilator and in the simulator.

The runs are given below, made by ``make formal`` one at a time on one
core of a shared machine, with the elapsed time that it reports.

==============  =====  =====  ===============  ====  ======
Run             Mode   Depth  Engine           Time  Result
==============  =====  =====  ===============  ====  ======
lat_et_prove    prove  2      smtbmc bitwuzla  12 s  pass
lat_et_reach    cover  8      smtbmc bitwuzla  8 s   pass
==============  =====  =====  ===============  ====  ======

On two faults planted in a copy of the sequencer, a terminated block that
releases its slots and a bypass pass that raises ``out_to_stage``, the
prove task was seen to end without a proof, its induction step failing.
A bounded run from reset fails on the first fault at step 7. The second
needs a bypass pass, which comes about 130 cycles after reset, and was not
run to a bounded failure.
