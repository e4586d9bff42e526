==========================
Penzance-TPC known issues
==========================

1 Open items
============

Every item below is a missed target, a check that does not run yet or a
known weakness. Each gives its reason.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Timing of the full link build (make synth)
     - See section 2.
   * - Timing of the terminal build (make synth-term)
     - See section 2.
   * - Layout and equivalence (make pnr)
     - Not set up. The macro threshold of DR11 is therefore not yet shown
       on a layout, and no routed netlist has been compared with the RTL.
   * - Formal proofs
     - ``make formal`` runs outside CI. It proves the selector's ranking at
       N_MAX = 32 (bounded, depth 7 and 8), the transpose bank map on the
       write staging and read generator (bounded, depth 40 and 24), that
       the transpose reads every written symbol exactly once at its mapped
       place for the 32-by-32 shape at four read delays (bounded, depth 72
       to 106, about 72 minutes in all), and the configuration held between
       block starts (unbounded, k-induction). Exact latency is not proved.
   * - Encoder syndrome proof
     - The proof of zero syndromes at 32-by-32 codes passes for the rows
       (whole encoder to depth 20, parity datapath to depth 33). The column
       part does not finish within its bound (the placement run stopped at
       depth 16 of 20, the block run at depth 32 of 37, each with no
       counterexample), so ``make formal`` fails on it. The columns are
       checked by the concurrent syndrome checker on every block of the
       encoder and link tests. Reset and sink stalls are held fixed in the
       proofs.
   * - Coverage target
     - ``make coverage`` measured 99.3 % of lines and 99.1 % of branches over
       every test of both builds, but it runs outside CI, and the test plan's
       cover points are not written yet.
   * - Random initial state
     - Runs in Verilator only. The simulator's command does not start from
       a random state.
   * - Mutant row 29
     - Waived. The mutant writes one entry past the end of an array, which
       the language drops, and its equivalence proof did not finish.
   * - Counter events
     - Each counter takes one event a cycle. Two events of one counter in a
       cycle cannot occur and are not exercised.
   * - Terminal output transpose macros
     - The output transpose of the terminal build uses 64 macros of
       2048 x 39 bits, of which two bits per word are used (about
       265,000 square micrometres). Packing several column pairs into a
       bank word would need write batching and a read bypass.
   * - Link output transpose in flops
     - The link build's output transpose banks (576 x 2 bits each) are
       below the 4,096-bit macro threshold and are built from flops, which
       synthesis counts as most of the link build's cells.
   * - Terminal transpose macro use
     - DEPTH 3,072 is mapped to two 2048-word macros per bank, so a quarter
       of each terminal bank's macro words is unused.
   * - Encoder input ready
     - ``s_axis_info_tready`` depends on ``s_axis_info_tuser`` in the same
       cycle, so that a start-of-block inside a block is not accepted, and
       the terminal build's ``s_axis_tready`` depends on ``s_axis_tvalid``
       and ``s_axis_tuser[0]`` for the same reason. The integrator must not
       make the sources' valid depend on ready.
   * - Encoder timing
     - The encoder has not been timed on its own. Its longest path is
       expected in the block setup (k - s products from the register
       block's setting).
   * - Encoder at the top level under reset
     - A reset during encoder traffic is tested in the encoder's unit
       tests only, not at the link top.
   * - Terminal sequencer size
     - ``pz_term_seq`` holds about 590 lines of logic in one file,
       close to the team's split limit.
   * - Drain rule with a cut frame
     - The terminal sequencer holds a block until the later of its release
       end and its last ``m_axis`` transfer, and the output stage's idle
       output can rise from the release end. For a cut frame the two differ
       by one cycle. No test combines a cut frame with a waiting commit.

2 Timing
========

Both builds are synthesized at the ASAP7 slow corner against the 480 MHz
clock (2,083 ps). Failing paths were fixed in the RTL, and no constraint was
relaxed. The figures below are those of the last run of each target, from
the netlist as synthesized before repair.

The table below gives the figures of the last run of each target.

==========================================  =================  =================
Figure                                      make synth (link)  make synth-term
==========================================  =================  =================
Clock target                                2,083 ps           2,083 ps
Worst setup slack, netlist as synthesized   -219.0 ps          -1.7 ps
Failing endpoints                           21                 1
Total negative slack                        -1,892 ps          -1.7 ps
Cells                                       1,038,932          223,863
Macros                                      692                153
Synthesis estimate after layout repair      +14 ps (estimate)  +42 ps (estimate)
Hold                                        not timed          not timed
==========================================  =================  =================

The link build was run three times after the output transpose and register
paths were fixed (-171.8 ps, then -199.1 ps and -219.0 ps as the encoder
joined the build), and the miss is left open at its last figure. Its failing
endpoints are 11 in the encoder and 10 in stage 1 of one engine's pattern
decoder:

* Encoder (``pz_enc``), -219 ps. The path runs from the beat counter through
  the line-end compares and the bit-span add (``offset + hi - lo``) into
  ``issue`` and the row counter, through nets of fan-out 28 to 91. The
  expected fix registers the next beat's row end, information end and span
  with the beat counter, so the span is one short add.
* Pattern decoder (``pz_tp_dec``) stage 1 of engine E6, -78 ps. The path runs
  from the aligned LRP positions through the beat-plus-offset add and the
  H-column table into the partial syndrome. The other seven engines meet it.
  Forming the partial syndromes in stage 2, which has 736 ps to spare, is the
  expected fix.

The terminal build was run three times (-352.9 ps, -63.2 ps, -1.7 ps). Its
one failing endpoint is in stage 2 of the pattern decoder (partial syndrome
into the located position of the m = 8 table), the same unit as the link
build's miss.
