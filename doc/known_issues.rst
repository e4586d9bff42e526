==========================
Penzance-TPC known issues
==========================

1 Open items
============

Every item below is a missed target, a check that does not run in full, a
feature not yet built or a known weakness. Each gives its reason. No item is
a known data corruption or a hang.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - CI time on two cores
     - The last two-core run of ``.ci/run`` took 3,046 s (51
       minutes) against an aim of 60 minutes, while the other cores of
       the machine ran synthesis, layout and another ``.ci/run`` (README,
       section 4). Release 1.3 took 1,611 s on the same machine with its
       other cores mostly idle. The run on an idle machine was not
       repeated, so the margin to 60 minutes on a loaded two-core runner
       is small. The link-top builds take the largest part of the test
       step, because Verilator writes the code of each of the eight
       engines separately, and its hierarchical mode stopped with an
       internal error on the engine.
   * - Hold margin in layout (make pnr)
     - Every unit meets hold at both corners, but no unit keeps the margin
       that the hold repair aims at (20 ps, 40 ps on out_release) at the
       fast corner, now that every output must also hold for 100 ps after
       the edge. The combining unit has the least hold slack there (README,
       section 3.3), against 10.78 ps in release 1.1, and the register
       block's two forms are next. The repair reaches its margin on global
       route parasitics, and detailed routing takes part of it back
       (section 3).
   * - Exact latency proof
     - The property is proved in parts (Penzance-TPC specification,
       section 6.4), at N_MAX = 32 and L_ENG = 29, where every engine
       line is one beat. The engine's latency on lines of two to eight
       beats is checked only by its own assertion in the tests. The
       descriptor store passage is proved by k-induction for any number
       of blocks, but on a sequencer of two stages, so a store reader's
       wait behind up to seven others is checked only in the top-level
       tests. The same harness closes at three stages (499 s of CPU),
       too long for CI. At four stages its induction had not closed
       after 41 minutes of CPU with the output holder's deadline at its
       own firing, and an earlier run did not close at eight stages
       within 14 minutes. The RAM queues of the release are proved by
       k-induction for any number of entries, and the whole release
       unit on RAM queues only to 18 cycles at narrowed timing (frames
       of one or two beats due two cycles apart), which covers two
       frames end to end and a pair read back from each RAM. The
       release at the builds' frame lengths is proved on flop queues,
       and holds on RAM queues because both give the release the same
       ports, an argument that no single run proves. An induction of
       the whole release unit on RAM queues gave no answer within 10
       minutes. The terminal pass schedule is proved by k-induction for
       every I from 1 to 8, but without aborts, and no cover run shows
       two blocks at I = 2 reached from reset; the schedule around an
       aborted block is checked by the pass checker in the top-level
       tests. The store and pass harnesses read internal registers of
       their units by name, so a rename stops them with an error. The
       packing lead is proved for two blocks end to end at 32-by-32
       codes of either t only. No proof runs on a whole top.
   * - Tops below the shipped sizes
     - A link top at N_MAX = 64 and a terminal top at N_MAX = 64 run in
       make test (link64_*, term64_*), and make lint checks both tops at
       N_MAX = 32 and 64. The link top at N_MAX = 32 runs back-to-back
       blocks and constant delay in make test-long only (link32_b2b,
       link32_const_delay), to save a third link build in CI. At
       N_MAX = 64 the terminal top runs back-to-back blocks at I = 1, 2
       and 8, a change after drain, constant delay, aborts and overruns,
       and leaves reset under traffic, commit races, the start-of-block
       storm, start-cycle parity, a cut frame during a drain and soft
       combining to N_MAX = 256. A terminal top at N_MAX = 32 or 128 runs
       in no test.
   * - Link cases moved to the top at N_MAX = 64
     - Sixteen link cases that use only codes up to n = 64 run in make test
       on the top at N_MAX = 64, whose pipeline is 1,434 cycles instead of
       4,622 (Penzance-TPC test plan, section 4.2). Each still runs on the
       shipped top at N_MAX = 128 in make test-long, outside CI. One branch
       of ``pz_comb_store``, the word address of a store with one beat a
       line (N_MAX = 32), is now reached only by make test-long, through
       the link top at N_MAX = 32.
   * - Soft-combining proof scope
     - The store's bank map and write side are proved by k-induction at
       N_MAX = 32, 128 and 256, with the banks cut out, one tracked symbol
       and the beats of a block back to back (specification, section 16.8).
       The store's read data (rows 0 to 7, 16 cycles) and the unit's buffer
       states and outcomes (20 cycles) are proved to bounded depths, and the
       claim that a combined beat reads exactly the kept R rests on these
       parts composed through the store's read contract, because an end to
       end run reached 36 of the 80 cycles that it needs. Gaps inside a
       block and slot reuse are checked in simulation only (comb,
       comb_term and the top-level combining tests).
   * - Combining store macros
     - The link build's store sits on 128 fakeram7_256x32 macros, of whose
       bits 62.5 % are used, and the terminal build's on 32
       fakeram7_2048x39 macros (51 %). A link bank is exactly 2,048 words
       deep, and the RAM wrapper takes the 2048-word macro only above that
       depth.
   * - Aborted combined block
     - The store read of a combined block stops one cycle after the block
       aborts, so its last beats in the L_COMB delay carry stale store data
       into E1, which drops them with the block. No decoded value depends
       on them.
   * - Combining event cycles in the top-level tests
     - The model places the final check of a block anywhere within eight
       cycles after its last beat, so the top-level combining tests keep
       starts, takes, releases and register reads at least 12 cycles away
       from such events. Meetings in one cycle are tested at the top level
       only where the specification defines their outcome (a start-of-block
       inside a combining block, a release in the start cycle of a read, a
       read directly after the last beat), and in the unit testbench
       otherwise. A refused request cannot occur in the link build, whose
       3-bit index always names one of its eight buffers.
   * - Combining cases at the terminal top
     - The terminal top runs five combining cases (both rules, exhaustion,
       refused indices, an aborted retransmission with a release during its
       read, and reset with buffers held). A miss while the buffer is being
       filled or its header differs, a kept frame dropped at overrun, a
       combined block that fails again, the saturated sum on every lane,
       maximum shortening and mixed traffic run at the link top only, and
       at the terminal size in the unit testbench (comb_term), which shares
       the unit with the link build.
   * - Terminal descriptor entries
     - The terminal sequencer holds each block's entry L_COMB cycles
       longer than its last pass. The lat_pass induction proves that at
       most the last three blocks started are in flight, so that a start
       never takes a busy entry of the four, but without aborts. With
       aborts an assertion checks it in every terminal test.
   * - Bound checker run counts
     - Every bound checker counts the cycles it checked out of reset, and
       the testbenches of the tops and of the bound units fail a test in
       which a checker counted none. The tops reach each checker by its
       path, so a bind to a renamed unit stops the build. The count shows
       that a checker is present, clocked and out of reset, not that it
       saw traffic, so a checker whose valid input was tied off would
       still pass it.
   * - Output latency of reduced sizes
     - L_OUT at N_MAX = 32 and 64 (Penzance-TPC specification, section 8.5)
       rests on packing leads measured by simulating the output stage over
       every code pair and shortening of the size, as the shipped figures
       do. The packing lead proof covers 32-by-32 codes only. At N_MAX = 32
       the top also runs the worst packing shape, (32,26) with s1 = 0 and
       s2 = 25, at L_OUT = 41 in link32_b2b (make test-long). The shipped
       L_OUT at N_MAX = 128 and 256 rests on runs of the same testbench made
       by hand outside make test (about 3 and 52 minutes), the one at 256
       against a bound of 420 cycles.
   * - Transpose proof scope
     - The slot counter and bank port registers of ``pz_tmem``, the RAM
       wrapper and the reorder buffer's data path at N_MAX = 128 and 256 are
       checked in simulation only (specification, section 7.4).
   * - Selector proof scope
     - The selector is proved stage by stage and composed by the argument of
       the specification, section 5.5. A proof of the whole selector in one
       run was not attempted again.
   * - Encoder proof scope
     - The encoder proofs run at N_MAX = 32, with the (32,26) and (32,21)
       codes free in each direction. The placement of each information bit,
       the output queue and ``m_axis_code`` framing, the codes of n = 64 and
       128 of either t and rows of more than one beat are checked in
       simulation only (specification, section 14.5). The datapath run
       takes about 160 s of processor time and ran out of a 600 s limit on
       a shared core, so its limit is now 900 s of elapsed time.
   * - Read start of the transpose read generator
     - The read generator's own assertion allows a read start in the cycle
       of the previous block's last access, which would make two blocks'
       output beats collide after an odd-cycle start. Both sequencers keep
       starts a block time apart, and the transpose checker asserts it.
   * - Mutant row 29
     - Waived. The mutant writes one entry past the end of an array, which
       the language drops, and its equivalence proof did not finish.
   * - Mutant row 49
     - Waived. The mutant changes the output transpose's macro threshold,
       which only chooses flops or macros for its banks, and every bank of
       both builds is above both thresholds. Its equivalence proof did not
       finish within 900 s.
   * - Counter events
     - Each counter takes one event a cycle. Two events of one counter in a
       cycle cannot occur and are not exercised.
   * - Terminal transpose macro use
     - DEPTH 3,072 is mapped to two 2048-word macros per bank, so a quarter
       of each terminal bank's macro words is unused.
   * - Input ready depends on the source
     - ``s_axis_info_tready`` depends on ``s_axis_info_tuser`` in the same
       cycle, so that a start-of-block inside a block is not accepted, and
       the terminal build's ``s_axis_tready`` depends on ``s_axis_tvalid``
       and ``s_axis_tuser[0]`` for the same reason. The integrator must not
       make the sources' valid depend on ready.
   * - Setup budget between units
     - Layout gives every unit port the block's budget (interface, section
       1.1), under which a unit may take up to 1,408 ps of the period on
       its own side of a port. The minimum delays compose across units,
       but the maximum delays do not, so two units that each take more
       than 625 ps of one path between them could miss the period
       together. Such paths are timed in synthesis of each whole build,
       and no layout of a whole build is run.
   * - Reset removal
     - Recovery of ``rst_n`` is timed in layout from the clock tree on.
       Removal is left untimed at unit edges, where an ideal-clock input
       delay misses every removal check by the clock tree's latency, and
       must be checked at the integrating top.
   * - Terminal sequencer size
     - ``pz_term_seq`` holds about 700 lines of logic in one file, about 590
       before early termination added its entry flags, bypass marking and
       check routing. Its entry state and engine-side framing were not
       split into files of their own.
   * - Synthesis margins
     - Both builds meet 2,083 ps in synthesis, but by little, on the
       netlist and on the layout estimate (README, section 3.1), whose
       margins are about 10 ps in both builds. Synthesis spends spare slack
       on area, and unrelated changes have moved the worst path by tens of
       picoseconds in both builds. In one terminal run the
       pattern decoder's joined code register missed the clock by 89.3 ps
       until each locator kept its own. The weakest paths are the
       combining unit's buffer states behind ``s_axis_tuser``, the
       encoder's block end, the transposes' read address and, in the
       terminal build's layout estimate, the engine's copy of the line
       buffer for the reliability unit (nets of up to 118 loads).
   * - Early termination proof scope
     - The two-sequencer proof (lat_et) runs at N_MAX = 32, so at T = 32
       and K = 3 only, and assumes that the registers without reset power
       up equal in both copies. Larger T is checked by the term_seq
       testbench and the top-level tests. Its induction closes at depth 2
       on the list of schedule registers named in its script, so a new
       schedule register must be added there (a missing one makes the
       induction fail, not pass). For a bypass pass that would raise
       ``out_to_stage``, planted in a copy, the proof fails only in the
       induction step, and no trace from reset was found in the time
       tried. The engine proof (lat_engine) also runs at N_MAX = 32, where
       every line is one beat, so the framing of multi-beat bypass lines
       (lines cut short, and the mark that drops them) is checked only by
       the engine testbenches at N_MAX = 128 and 256.
   * - Early termination checks
     - The term_seq testbench answers every check exactly three cycles
       after a pass's last beat, so the sequencer's assertion that a result
       arrives before the block's next pass reaches the engine
       (a_et_in_time) fires only on a copy of the testbench that answers
       40 cycles late, where it was seen to fail. The sequencer does not
       flag a missing result, and the block then runs on to I
       iterations. The engine asserts held inputs at the selector, the
       line record's first stage and the reliability unit's beat. The
       aligner, side pipes and pattern decoder get no valid line in
       bypass, but their data settles on the last decoded line's values
       only after that line drains.
   * - Early termination top-level cases
     - The cover points of the termination cases combine what the
       testbench sees at the ports with facts that the model writes into
       the case files, so that a block is in bypass when reset falls
       (c_et_reset_in_bypass) rests on the model. In term64_et_short and
       term64_et_comb no block's decisions at termination differ from a
       full decode, so there only the iterations field and the counters
       show that termination happened. ET_BLOCKS and ET_BYPASSES are read
       at the end of each case and cleared mid-case only in
       term64_et_change, and their saturation is not reached.
   * - Early termination figures
     - The toggle count of make toggles covers every signal of the
       engine's selector, pattern decoder and reliability unit, and
       leaves out the rest of the engine (the line scan's syndrome logic
       still switches on D), the transpose memory, sequencer and output
       stage, the clock tree and glitches. It is not a power figure, and
       the script does not itself check that termination took place,
       which rests on the testbench's reads of ET_BLOCKS and ET_BYPASSES.
       make accuracy checks its stopping rule against the terminal model
       on the first 250 of the 2,000 blocks of each point only, its error
       rates at 3.25 and 3.5 dB are zero with termination on and off, and
       I = 8 is run with the reset half-iteration parameters only.
   * - Mutant row 98
     - The row flips an elaboration check of the terminal sequencer, and
       every build of the mutant stops with the check's error, so the row
       can be neither run nor killed. It is marked gone, and row 102 was
       drawn in its place from the same unit's changed lines.
   * - Floating-point reference of the t = 2 codes
     - The reference normalizes W and leads the fixed-point model at every
       point of the (64,51)^2 curve of make accuracy, but its schedule
       rests on a sweep of 1,000 blocks a point (Penzance-TPC
       specification, section 17.6). At 3.0 dB the sweep's choice rests
       on a few errors (5 against 18 of the fixed-point model). The chosen
       last beta of 2.0 is the lowest value swept, so a lower one was not
       tried, and one grid step away (a last alpha of 0.3) the reference
       loses to the fixed-point model at 2.75 and 3.0 dB. The t = 1
       reference does not normalize W, so the two references are defined
       differently.
   * - Mutant row 87
     - The fault in the reliability unit's pair comparison is caught in
       hi_engine only by the unit's own assertion a_entries_agree, not by
       the comparison of the output beats with the model.
   * - Locator proof start and order
     - The locator tasks check the outputs from cycle LOC_LAT + 1 on, and
       the rejection tasks take the three positions of a free error in
       increasing order. Both rest on arguments given in the Penzance-TPC
       specification, section 17.9, which no run proves.
   * - Locator field lemma at m = 8
     - The locator's rejection tasks at t = 2 assume a lemma of the field,
       that three distinct positions never have S3 = S1^3, which the lemma
       task of each m proves (Penzance-TPC specification, section 17.9). At
       m = 8 the lemma took 322 CPU seconds, more than the formal step can
       spend on the locator, so it runs in ``make formal-long`` and not in
       ``make formal``. It depends on no logic of the design, only on the
       field polynomial. The same rejection also follows from the m8 task
       and the minimum distance of the code.
   * - Abort cases at the first engine output beat
     - link_abort_first_out and term_abort_first_out send rows of one
       beat only. The first block is cut after 29 or 30 rows in T1 (link)
       or after 44 or 45 beats (terminal), and the second block within two
       beats of its first output beat. Rows of several beats, lines partly
       written when the abort comes and other counts are not tried. Their
       cover points take the count of written lines from the model, not
       from the design. tb_link_top prints a measured L_LINK of 4,756 for
       link_abort_first_out, because it measures from the first
       start-of-block even when that block is aborted. No script reads
       that line, and every frame's cycle is checked.
   * - Sequence numbers in the write staging
     - The transpose write staging ends an aborted block's framing when an
       abort names the sequence number of the block it writes. This relies
       on no two blocks of the same number being in one memory's write path
       at once, which holds at the present block spacing but is not proved.
   * - Terminal write shape after an abort
     - A block aborted in the cycle of its first output beat raises its
       write start, whose beat and row counts are read from the run
       configuration when the start fires. If the next block starts in the
       cycle after the abort with a newly applied configuration, the aborted
       block's lone beat is staged with the new shape. Its words are never
       read, and the staging ends its framing at once, but no test makes
       this case.
   * - ACTIVE_TOTAL delay
     - In the terminal build the constant-delay flag and total that select
       ACTIVE_TOTAL are delayed by five cycles, the latency controller's
       lag, which the register block states as its own constant. Only the
       assertion a_total_lag_matches ties the two. STATUS[2] follows the
       active copy at once, so for five cycles after a start that leaves
       constant delay it reads 0 while ACTIVE_TOTAL still reads the old
       total. The register proof covers the link form only, and the top
       tests read ACTIVE_TOTAL within a few cycles of a start only in
       term_active_total.
   * - Coverage exclusion of assertions
     - The exclusion of assertion sections reads the source text and ends a
       section at the next ruled title or at the end of the block or
       generate branch that holds it, counting begin, end, generate and
       endgenerate. A macro that expands to these words inside a section
       would mislead it, and none exists. A few assertions stand outside
       the assertion sections (in ``pz_lat_ctrl`` and ``pz_regs_cfg``) and
       are counted. The helper logic of the assertions in several units is
       not kept out of synthesis by a guard, and is left to synthesis to
       remove because it drives nothing.
   * - Mutant row 104
     - The row was drawn on a line of the terminal sequencer's assertion
       helper logic, so its kill shows that a_write_start fires on a wrong
       helper, not that a test finds a design fault.
   * - Three-dimensional product codes
     - Not built. The requirements list them as later work, and this
       release does not take them on. Every unit works on a grid of rows
       and columns. The transpose memories, the combining store and the
       output transpose map two axes, the sequencers run two passes an
       iteration, and CODE holds a row code and a column code only. The
       smallest cube, 32 by 32 by 32, is 1,024 beats, twice the link
       build's T_MAX.
   * - Per-block adaptive alpha
     - Not built. The requirements list it as later work, and this release
       does not take it on. Alpha is programmed per half-iteration (HI0 to
       HI15) and is the same for every block of a configuration, and no
       unit measures the extrinsic values of a block. In the link build the
       last beat of a 512-beat block leaves an engine 9 cycles
       (L_TP - T_MAX + 1) before the block's first beat enters the next
       engine, so a per-block alpha must be formed within those cycles or
       the stage schedule must grow.

2 Timing
========

Both builds are synthesized at the ASAP7 slow corner against the 480 MHz
clock (2,083 ps), with the constraints and the synthesis memory limit
unchanged. The figures of the last runs are given in the README, section
3.1. Synthesis does not time hold. Both builds meet the clock on the
netlist and on the layout estimate, by small margins (section 1,
synthesis margins). Synthesis spends spare slack on area, so the worst
path moves between runs. Paths that surfaced in earlier runs and were
fixed in the RTL are the encoder's beat sequencer and word ring, the
pattern decoder's partial syndrome and located position, the release
buffer's RAM queue, the output FIFO's RAM queue behind the sink
ready, the input formatter's block end, the terminal latency controller's
due cycle, the terminal transpose memory's write enable, the engine's
alpha*W stage, the register block's abort tag and the pattern decoder's
code register in each locator.

3 Layout
========

``make pnr`` lays out every unit at the sizes of the README, at both corners
and at 2,083 ps. In the last run, on the present RTL, every unit
routes with no DRC violation and no unrouted net, meets setup and hold at
both corners and is proved equal to its RTL. The units of the output stage
run with soft output, and the combining unit runs at (64,57) with its
store on 32 macros of 256x32.

The figures of the last run are given in the README, section 3.3. The
lowest setup slack is that of the latency controller at WC. In release 1.2
the lowest was 96.10 ps in the transpose memory, on the recovery of
``rst_n`` at a bank port register. Recovery is timed from the clock tree
on, and the input delay of ``rst_n`` takes 625 ps of the period.

In the first run of the hold repair it stopped at the flow's default buffer
limit and left the fast corner short on five units (tmem -11.02 ps,
out_fifo -4.60 ps, out_tp -3.78 ps, term_seq -0.72 ps, out_release
-0.16 ps). A second hold repair with a higher buffer limit now runs after
the clock tree and after global route, and every unit meets. On the
release buffer detailed routing then took 18 ps of the 20 ps margin, on
wires into the macro data pins, and left 2.22 ps at BC. Its repair now aims
at 40 ps (it ended at 20.17 ps in release 1.2). The engine and the output
stage are laid out unit by unit, because each passes 40,000 cells at
(64,57).
