==========================
Penzance-TPC known issues
==========================

1 Open items
============

Every item below is a missed target, a missing feature, a check that does
not run yet or a known weakness. Each gives its reason.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Terminal build (pz_term_top)
     - Not built yet. The specification, section 13, gives its schedule.
       Its transpose needs a read lead of 12 cycles (B_MAX + 4), where the
       package still holds the link build's 8.
   * - Encoder (pz_enc)
     - Not built yet. The link top has no encoder streams, and the encoder
       setting of the register block is never applied.
   * - Formal proofs
     - ``make formal`` proves the selector's ranking at N_MAX = 32 with
       some lanes held excluded and narrowed magnitudes (bounded, depth 7
       and 8), the transpose bank map on the write staging and read
       generator (bounded, depth 40 and 24) and the configuration held
       between block starts (unbounded, k-induction). Exact latency, no
       loss or duplication in the transpose and the encoder's syndromes
       are not proved yet. The harnesses' concurrent SVA copies are not
       yet run in the simulator, and formal runs outside CI. The engine
       decoder does not build at N_MAX = 32.
   * - Coverage target
     - ``make coverage`` reports 100.0 % of lines and 99.8 % of branches
       (Verilator's points) but runs outside CI, and the test plan's cover
       points are not written yet.
   * - Layout and equivalence (make pnr)
     - Not set up. The macro threshold of DR11 is therefore not yet shown
       on a layout.
   * - Timing of the full link build (make synth)
     - See section 2.
   * - Random initial state
     - Runs in Verilator only. The simulator's command does not start from
       a random state.
   * - Transpose abort discard
     - Dropping an aborted block's staging entries changes no data at the
       ports, because those words only fill the aborted block's own time
       slots. A mutant that removes the discard survives every test.
   * - Output stage queues
     - The header and block queues (64 x 96 and 55 x 120 bits) are kept in
       flops rather than behind the RAM wrapper, so synthesis needs its
       memory limit raised to 8,192 bits.
   * - Mutant row 29
     - Waived. The mutant writes one entry past the end of an array, which
       the language drops, and its equivalence proof did not finish.
   * - Synthesis lint warnings
     - ``make elab`` passes but warns at 19 places that an x written in the
       RTL can pass an operator into two-state logic, where simulation and
       the netlist may differ. They have not been reviewed one by one.
   * - Counter events
     - Each counter takes one event a cycle. Two events of one counter in a
       cycle cannot occur in the link build and are not exercised.

2 Timing
========

The full link build misses the 480 MHz clock at the ASAP7 slow corner in the
netlist as synthesized. Two rounds of RTL fixes brought the worst setup
slack from -684 ps to -109 ps, and the miss is left open at that figure. The
figures below come from ``make synth``.

==========================================  ==============================
Figure                                      Value
==========================================  ==============================
Clock target                                2,083 ps (480 MHz)
Worst setup slack, netlist as synthesized   -109.4 ps (24 endpoints)
Total negative slack                        -929 ps
Synthesis estimate after layout repair      +70 ps (estimate, no layout)
Hold                                        not timed by synthesis
==========================================  ==============================

Every failing endpoint is a bank read address of the output transpose
(``pz_out_tp``). The path runs from the reader's block queue through its
next-state logic into the per-lane address, which multiplies by the
column beat count, adds and wraps. Taking the multiply off the per-cycle
path, by computing each lane's stride once per block, is the expected fix.
