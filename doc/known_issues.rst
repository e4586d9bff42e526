==========================
Penzance-TPC known issues
==========================

1 Open items
============

Every item below is a missed target, a failing test, a known weakness or a
feature not built yet. Each line gives the reason.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Terminal build (pz_term_top)
     - Not built yet. The specification, section 13, gives its schedule.
   * - Encoder (pz_enc)
     - Not built yet. The link top has no encoder streams.
   * - Coverage, formal and release layout targets
     - Not set up yet. They join once every unit runs at the top level.
