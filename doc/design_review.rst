===============================
Penzance-TPC design review
===============================

1 Findings
==========

The plan was reviewed before design work by working concrete cases through
it. Each finding below was shown with a failing case and the plan was fixed
as stated. The last column names the test that covers the finding, or says
that none does yet.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 32 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR1
     - The first output beat sits at a fixed offset after the output read
       starts while the read passes shortened rows. (128,120) columns with
       s1 = 31 need an offset of at least 126, and unshortened blocks then
       hold 118 packed beats, which overflows the 64-entry FIFO.
     - serious
     - The reader reads only rows and beats holding information bits. Packed
       beats wait in a release buffer until the due cycle, and only the FIFO
       absorbs sink stalls (specification, section 8.3).
     - out_stage (worst shortening pairs, sink always ready, 63-cycle stall); link64_backpressure
   * - DR2
     - A commit lowering the constant-delay total applied at the next block
       start makes that block due about 968 cycles before the block ahead of
       it.
     - serious
     - The commit stays pending until the input has been idle for d cycles
       (specification, section 9.3).
     - regs; link_const_delay (lowering by 300 waits for exactly 300 idle cycles, leaving the mode waits for 900); proof lat_release (due cycles at least 32 apart, which the rule guarantees)
   * - DR3
     - A start-of-block on every beat aborts a one-beat block each cycle, so
       thousands of one-beat frames would be in flight and tags land on the
       wrong frames.
     - serious
     - Aborted blocks give no frame. Descriptors and tags are stored only for
       complete blocks (specification, section 6.3).
     - link64_sob_storm; iter_seq (start-of-block on every beat for 300 cycles)
   * - DR4
     - In the terminal build natural latencies span about 63,000 cycles, so
       a pad limit of 1,024 refuses most shared totals.
     - serious
     - P_MAX of the terminal build covers the whole spread (specification,
       section 13).
     - term_const_delay (one total over (32,26)^2 at I = 1, (256,247)^2 at
       I = 8 and a shortened mixed code at I = 3, every frame at the total);
       proof lat_due (due cycle at t0 + L_TERM or the total for every
       accepted configuration)
   * - DR5
     - A source sending only transmitted values on shortened codes carries
       fewer than 32 values per cycle against the grid time.
     - serious
     - No change, for the reason given in the specification, section 3. The
       input carries shortened positions as empty lanes.
     - in_fmt (junk in empty lanes, every shortening class); link tests send junk in empty lanes
   * - DR6
     - A table of four committed configurations fills by the third block when
       every block changes configuration, so a later block runs with the
       wrong code.
     - serious
     - Every link block carries its own configuration snapshot in its
       descriptor (specification, section 6.3).
     - link_mixed (code, shortening, patterns, rule and parameters change on every one of 73 blocks); iter_seq (every ordered shape pair)
   * - DR7
     - Terminal build: a block that starts right after an abort overlaps
       another block's pass-0 slot.
     - serious
     - Ready stays low until the next free pass-0 slot (specification,
       section 13).
     - term_abort (gap and start-of-block at the first, a middle and the
       last beat, each followed directly by a good block, with the decoder
       idle and with a block in flight); term_sob_storm; term_drain_cut
       (a cut frame while a commit waits for the drain)
   * - DR8
     - A gap at beat 6 of a (128,120) block followed by a (32,26) block leaves
       E1 framed for the old block and T1 staging pairing old data with the
       new block.
     - serious
     - The formatter signals the abort in the cycle of the gap. E1 discards
       the aborted block's lines, and T1's write staging ends the block's
       framing after the beat of the abort cycle and restarts at the next
       start-of-block. The aborted block's staged words only fill its own
       write slots (specification, sections 5.4 and 7.3).
     - link_abort; hi_engine (abort at every beat); tmem (abort at every beat of every shape); iter_seq (aborts around the first transpose write); proof tmem_write (blocks cut by a gap, a start-of-block or an abort at any beat, stray beats never written, later blocks' words in their own slots)
   * - DR9
     - A sink stall that fills the FIFO with block N, followed by block N+1's
       first beat, would mark complete block N as truncated.
     - minor
     - A cut on a block's first beat drops that block whole and touches no
       earlier beat (specification, section 8.4).
     - out_stage; link64_backpressure (cut at the first, middle and last beat)
   * - DR10
     - A B = 4 block directly after a B = 1 block at a transpose gets too few
       read slots for its first column.
     - minor
     - Every block is read at the lead of the largest B (specification,
       section 7.1).
     - tmem (all 256 ordered shape pairs back to back); iter_seq; proof tmem_read (every shape after any other, every read delay in the window, at N_MAX = 128 and 256)
   * - DR11
     - At the layout size the transpose banks fall under the 4,096-bit
       macro threshold and are never placed as SRAM.
     - minor
     - The RAM wrapper's threshold is a parameter set by the layout
       configuration.
     - make pnr (tmem at (64,57) with the threshold at 2,048 bits, 32
       banks placed as 256x32 macros)

2 Second review
===============

A second reading of the plan against the requirements found the cases
below. Each was checked against the specification as it stands.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 32 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR12
     - An abort early in block B clears all of E1's pipeline and T1's write
       staging, which still hold the last rows of the complete block A ahead
       of it. A is then decoded from stale memory with no error counted.
     - serious
     - Every engine beat carries its block's sequence number, and an abort
       drops only the aborted block's beats (specification, section 5.4).
       The transpose ends only the framing of the block that the abort
       names, and every word of the aborted block is written in its own
       slot before the next block's first word (specification, section 7.3).
     - tmem (abort from the last beat to two cycles after it, block ahead read back exactly); link_abort; proof lat_engine (an aborted block's beats dropped, every other beat at L_ENG); proof tmem_write
   * - DR13
     - Lowering the total by d applies once no block has started for d
       cycles, measured from the previous start. The earlier block's output
       frame is still leaving when the next block becomes due.
     - serious
     - The d idle cycles count only cycles with no accepted beat inside a
       block, so they start at the end of the previous block's input
       (specification, section 9.3).
     - regs; link_const_delay
   * - DR14
     - The encoder's setting is applied by the decoder's start-of-block, so
       it can change in the middle of an encoder block or never apply when
       no block is received.
     - serious
     - The encoder setting has its own pending copy, loaded by ENC_COMMIT and
       applied at the encoder's own next block start (specification,
       section 9.4).
     - regs (encoder pending copy); link_enc_dr14 (encoder commits and setting
       changes while decoder blocks pass); proof regs (encoder fields change
       only at the encoder's block start and take the setting offered then),
       whose properties also run as assertions in the regs and top-level
       tests
   * - DR15
     - Shadow writes made after a COMMIT but before the next start-of-block
       reach the active configuration unchecked.
     - serious
     - COMMIT copies the checked shadow into a pending copy, and the active
       copy loads only from it. A second valid COMMIT replaces the pending
       one (specification, section 9.1).
     - regs (shadow write after COMMIT, second COMMIT)

3 Soft output and soft combining
================================

The plan for soft output and soft combining was reviewed before design work
in the same way, against the specification of the first release. The ids
continue after DR15. Each finding names the tests that cover its fix in the
built design (specification, section 16).

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 32 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR16
     - The soft output is taken as E8's reliability F alone. In a (64,57)
       column that is already a codeword, with LRP magnitudes 2, 4, 5 and
       7, the LRPs report a gap of 43 while every other bit, including bits
       with R' of 60, reports beta = 18. A line with no codeword reports 18
       everywhere, so the value says little about the bit and moves with
       beta.
     - serious
     - Where F is a measured gap the soft value is F*d, and where F is beta
       or gamma it is sat63(R' + F*d), 7 bits (specification, section 4,
       step 11). The model shows the error rate of the hard bits falling as
       the soft magnitude grows before any RTL was written.
     - make accuracy (error rate per soft magnitude, both rules); hi_engine,
       hi_engine_256, hi_engine_32 (every lane's soft value); every link
       top-level test compares every soft field of m_axis; link_soft (gap,
       beta, gamma, no codeword and opposite-sign cover points)
   * - DR17
     - A store indexed by the source and written at the input must hold
       every block. Back-to-back (128,120) blocks with buffer = block mod 8
       overwrite block 0's copy at 4,096 cycles, before its pass flag is
       known at about 4,560, and the store would grow with the link's
       feedback delay.
     - serious
     - Buffers are filled at the last half-iteration, only for blocks that
       asked to be kept, and held only when the block fails. NB = 8 in the
       link build and 4 in the terminal build.
     - link64_comb_rules and term_comb_rules (failed blocks kept and combined
       long after, both rules); link64_comb_exhaust and term_comb_exhaust
       (a failure beyond NB not kept and counted); comb and comb_term
   * - DR18
     - Combined values written in place under the combine index. A
       retransmission that aborts at beat 300 destroys the kept block, and a
       start-of-block combining from the same buffer reads a mix of both.
     - serious
     - The store is never written in place. Combining only reads, and a
       combined block that fails again is kept in a newly taken buffer. The
       combined buffer is freed when the retransmission's input completes
       and stays held if it aborts.
     - link64_comb_abort and term_comb_abort (retransmission aborted
       mid-block, buffer still HELD, sent again and combined; a
       start-of-block inside a combining block); link64_comb_again (a
       combined block that fails again takes a new buffer); comb
   * - DR19
     - In the terminal build (NB = 4) an index of 5 gave two outcomes in the
       plan's table, and a write to buffer 5 wrapped onto buffer 1.
     - serious
     - Combining only reads. An index not below NB is refused and nothing is
       read or written. Keeping takes a free buffer chosen by the unit, not
       the index.
     - term_comb_refused (indices 4 to 7 refused, nothing read or
       written, counted); comb_term; proof comb_unit (section 16.8)
   * - DR20
     - The read lead L_COMB moves the latency of blocks that use neither
       feature, so a system in constant-delay mode at the reset total has
       its COMMIT refused after the change.
     - minor
     - Kept and stated. The lead is a fixed cost of every block, L_LINK
       stays at most 5,000, and the reset values, ID version and figures
       follow the new formulas.
     - every link and terminal top-level test (first beat at the new
       formula, L_LINK = 4,564 in release 1.1 and 4,622 with the
       double-error-correcting components); regs, regs_term, regs_32, regs_64 and
       regs_term64 (reset values of TOTAL, LATENCY and ID)
   * - DR21
     - The root of z^2 + z = c was to come from a half-trace table, which
       solves the equation only for odd m. On (64,51), pattern 0, errors at
       positions 0 and 1 give c of trace 0, but the half-trace gives z = 0
       or 1, so no two-error pattern is corrected at m = 6 or 8.
     - serious
     - A root table built by enumeration for every m (root[z^2 + z] = z for
       each z with bit 0 clear, every other entry flagged trace 1), checked
       entry by entry by its generator (specification, section 17.4).
     - tpd_locator (every S1, S3 and parity of every t = 2 code); tp_dec;
       the locator proof (section 17.9), whose rejection at m = 8 rests on
       a field lemma run by make formal-long
   * - DR22
     - A longer L_ENG breaks the descriptor store's hand-over to the output
       holder, which must hold block N+1 when E8 fires it while it fires N
       itself at s_8 + L_ENG - 1. With L_ENG = 32 and back-to-back blocks
       of T = 32, such as (32,21)^2, the hand-over fails on every pair.
     - serious
     - The output holder's deadline is its own firing, as for the stage
       holders, and readers are granted lowest first. Every holder is full
       at least 21 cycles before it fires at any L_ENG (specification,
       sections 6.3 and 17.8).
     - iter_seq (back-to-back 32-cycle blocks at N_MAX = 128, a_out_held
       and a_wait_bound); link_t2; lat_store

4 Early termination
===================

The plan for early termination in the terminal build was reviewed before
design work in the same way. Each finding names the tests and proofs that
cover its fix in the built design (specification, section 18).

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 32 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR23
     - The only latency proof named for termination cannot reach it, and
       the engine's new bypass path has no proof. The pass-schedule run is
       bounded at 100 cycles with I = 1, where nothing can terminate. At
       I = 2 on (32,26)^2 (T = 32, K = 3) the first bypass pass enters at
       cycle 196 and the descriptor leaves at 317. A bypass path one
       register short leaves beats at L_ENG - 1 and passes every planned
       proof.
     - serious
     - The engine latency proof takes a free bypass bit and input D per
       line and proves exact L_ENG, R unchanged and D, W and the soft
       value of bypass beats. Two copies of the terminal sequencer, one
       with check results tied off and one with them, the enable and
       ET_MIN free, give equal schedule outputs in every cycle with I free
       from 1 to 8, by k-induction (specification, section 18.8). The pass
       checker runs in top-level tests with termination at I = 2 and 8.
     - lat_engine (fails at step 30 on a bypass path one register
       short, planted in a copy); lat_et (k-induction, depth 2, and a
       cover run that reaches a termination); term64_et_b2b_i2,
       term64_et_b2b_i8 and term_et_b2b_t2048 with the pass checker
       bound; term_seq (a second sequencer without check results,
       compared in every cycle)
   * - DR24
     - Holding the selector's stage registers with enables off makes its
       proof's coverage argument false. With T = 32, K = 3 and B = 1, the
       merged list of one block's last decoded line sits through 32 bypass
       lines of another, and a fault leaking it into the next decoded line
       needs load, hold and check, three cycles, which the depth-2 stage
       run cannot contain.
     - serious
     - No stage register of the selector, pattern decoder or reliability
       unit gets an enable. The engine holds each unit's inputs (the scan
       point, the line record, the side pipes) and clears only their valid
       bits, so the stage registers load every cycle and reload the same
       values (specification, section 18.4).
     - hi_engine, hi_engine_32 and hi_engine_256 (bypass lines mixed with
       decoded lines, with a_bypass_no_select_line,
       a_bypass_no_decoder_line, a_bypass_no_rel_line and the held-input
       assertions); the selector proof, unchanged; make toggles

5 Faults found in the released design
=====================================

The faults below were found in the released design by working cases
through it at the ports, and were fixed in the design and its constraints.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 32 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR25
     - Link build, (32,26) rows by (64,57) columns. Block X is cut by a gap
       after 62 beats, so it has written an odd count of lines into T1.
       Block Y is cut after L_FMT + L_ENG = 34 beats, so its abort reaches
       E1 in the cycle of its first output beat. E1 delivers that beat, but
       the sequencer dropped Y's transpose start-of-block, and T1 took the
       beat as X's next line. Its pair entry missed its write slot and
       stayed at the head of the pair queue, and the next two blocks were
       decoded from wrong R and W. The terminal build failed the same way.
     - serious
     - Both sequencers raise the transpose start-of-block of every block
       whose first output beat the engine delivers. The write staging keeps
       the sequence number of the block it writes, ends that block's framing
       after the beat of its abort cycle, and drops any beat that follows no
       start-of-block (specification, sections 5.4, 7.3 and 13.5).
     - link_abort_first_out and term_abort_first_out (the case, then the
       second block cut 2 beats either side of its first output beat after
       odd and even counts, by a gap and by a start-of-block); iter_seq,
       term_seq and tmem; proof tmem_write (stray beats never written)
   * - DR26
     - Terminal build. A start that leaves constant delay moves the active
       copy at once, while LATENCY follows five cycles later, so ACTIVE_TOTAL
       read 2,604, the old LATENCY, in those five cycles, a value never in
       force.
     - minor
     - The constant-delay flag and total that select ACTIVE_TOTAL are
       delayed to switch with LATENCY, so a read within five cycles of the
       start returns the total before the commit (interface, section 4.7).
     - term_active_total; regs_term and regs_term64 (leaving, entering and
       changing constant delay, reads at S+1 to S+8)
   * - DR27
     - Every output carried a minimum delay of +50 ps, which any output
       meets, while every input assumed that its driver held it for 100 ps
       after the edge. The hold budget at every unit edge was assumed and
       never checked.
     - serious
     - Every output carries a minimum delay of -100 ps, so layout holds each
       output for the 100 ps that every input assumes (interface, section
       1.1).
     - make pnr (every unit meets hold at both corners under the new
       budget)
