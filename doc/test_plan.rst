===========================
Penzance-TPC test plan
===========================

1 Verification
==============

Penzance-TPC is verified against its bit-exact reference model (dv/model). The
model writes the stimulus and the expected output of every top-level and
engine test from fixed seeds, and each testbench compares every output beat,
its cycle and every register read with the model. The hardest units have
testbenches of their own. The tests are listed in ``dv/tests.list`` and run
with ``make test`` in Verilator and in the simulator, with assertions on.
``make test-long`` runs the cases of ``dv/tests_long.list`` in the same way,
outside CI (section 4.2).

The link top testbench also compares the soft field of every lane of every
``m_axis`` beat with the model, in the same cycle as the beat. This includes
the beats that a cut frame sends and the zero fields past a frame's last
information bit. A dropped frame sends nothing, so it has no soft field to
compare. The model's link case ``link_soft`` fails to generate unless its
frames carry, on information bits, every source of the last half-iteration's
soft value, both saturation limits, a sign opposite to the hard bit and a
frame of one information bit.

Both simulators start the design from a random state. Verilator sets every
variable of the design to a random value drawn from the test's seed, and the
simulator starts every flop and memory of the design under test from a
random two-state value drawn from the same seed.

2 Cover points
==============

2.1 Checkers
------------

The cover points are SVA cover properties and covergroups in checkers that
are bound to the units of both tops in the top-level tests. A checker sees
only the ports of its unit, as listed below.

=====================  ====================  ==========================================
Checker                Bound to              Observes
=====================  ====================  ==========================================
``pz_engine_cover``    ``pz_hi_engine``      line context, R and W in, W and D out
``pz_lrp_cover``       ``pz_lrp_sel``        reliabilities of a line and its LRP set
``pz_decode_cover``    ``pz_tp_dec``         line syndromes, LRP set, code, shortening
                                             and pattern count in, candidates of every
                                             pattern out
``pz_input_cover``     ``pz_in_fmt``         block starts with their configuration,
                                             ends, aborts and reset
``pz_config_cover``    ``pz_regs``           configuration of every completed block,
                                             COMMIT writes
``pz_output_cover``    ``pz_out_stage``      descriptors, ``m_axis`` frames, overruns
``pz_fifo_cover``      ``pz_out_fifo``       output FIFO full
``pz_encoder_cover``   ``pz_enc``            information stream and encoder events
``pz_soft_cover``      ``pz_hi_engine`` E8   soft value of every lane at E8's output
                       (link)                and the source of its F
``pz_comb_cover``      ``pz_comb``           block events and requests, outcome, buffer
                                             take, final check, frame report,
                                             COMB_RELEASE and COMB_HELD
=====================  ====================  ==========================================

``pz_soft_port_cover`` is placed in the link top testbench instead of being
bound, and observes ``m_axis`` with its soft sideband. ``pz_et_cover`` is
placed in the terminal top testbench in the same way (section 2.5), and so is
``pz_term_cover`` (section 2.6). The FILLING state of a
buffer is not a port of ``pz_comb``, so ``pz_comb_cover`` rebuilds it from the
take, the final check and the frame report of each buffer.

Every checker, the assertion checkers of the transpose memory, selector,
combining store, latency and encoder included, counts the cycles that it ran
out of reset. At the end of a test, the testbench of each top and of each
unit that carries a checker requires every count of its checkers to be above
zero, and an error line names each checker whose count is zero. In the tops
the counts are read by ``pz_link_ran_chk`` and ``pz_term_ran_chk``, which are
bound into the top and name every bound checker instance by its
hierarchical path. A bind whose unit was renamed therefore stops the build,
where Verilator would drop the bind without an error. The gate-level run of
the terminal top has no bound checkers and leaves this check out.

The reliability unit holds six cover points of its own, in the assertion
section of ``pz_rel``, because the decision and the slots of its
reliability entries are not seen at any port. They are listed in section
2.2 under ``pz_rel``.

Three checkers also assert what they can see. ``pz_engine_cover`` asserts that
every shortened position leaves an engine with W = +31 and D = 0, and
``pz_lrp_cover`` asserts that no unselected position of a line is less
reliable than the fourth LRP. ``pz_decode_cover`` builds each field from its
polynomial, decodes every pattern of every line by the case table of the
line's t (Penzance-TPC specification, section 4 and section 17.3), and
asserts that each pattern's candidate is valid exactly when the table gives
one and that a valid candidate has the LRP flips and extra positions the
table gives. Its t = 2 cover points count a pattern only when the decoder
gave that outcome.

2.2 Points
----------

Every cover point of the table below must be reached in its build by the
test named beside it. A covergroup row is reached when every bin of its
coverpoint or cross is hit, by the tests of its rows together. A block is
counted by its configuration when its input completes, and a code pair is
given as (row code, column code) with the code numbers of the
specification, section 2.1. ``make coverage`` reads the cover points from this
table and fails when one is not reached, or is not reached by its test.

======================================  ========  ====================  ========================================================
Cover point                             Build     Test                  Reached when
======================================  ========  ====================  ========================================================
pz_lrp_cover.c_tie_inside               link      link64_params         two of a line's four LRPs have equal reliability
pz_lrp_cover.c_tie_inside               terminal  term_b2b_i1           as above
pz_lrp_cover.c_tie_boundary             link      link64_params         a position outside the LRP set ties with the fourth LRP,
                                                                        so the lower index decides
pz_lrp_cover.c_tie_boundary             terminal  term_b2b_i1           as above
pz_decode_cover.c_no_codeword           link      link_mixed            no pattern of a line yields a codeword
pz_decode_cover.c_no_codeword           terminal  term_codes            as above
pz_engine_cover.c_max_shortening        link      link_mixed            a line with s = k - 1 enters an engine
pz_engine_cover.c_max_shortening        terminal  term_b2b_i1           as above
pz_engine_cover.c_saturated_line        link      link64_saturation     every unshortened position of a line has R + alpha*W
                                                                        beyond 63 in magnitude and leaves with W at +31 or -31
pz_input_cover.c_abort_then_good        link      link_abort            the block after an abort starts in the abort cycle or
                                                                        the next cycle with ready high, and completes
pz_input_cover.c_abort_then_good        terminal  term_abort            as above
pz_input_cover.c_reset_in_block         link      link64_reset          reset is asserted while a block is open at the input
pz_input_cover.c_reset_in_block         terminal  term_reset            as above
pz_input_cover.c_abort_first_out        link      link_abort_first_out  a block is aborted in the cycle of its first E1 output
                                                                        beat, and the last block to write into T1 before it was
                                                                        aborted after an odd number of whole lines
pz_config_cover.cg_block.x_codes        link      link_mixed            every row and column code pair, 3 by 3
pz_config_cover.cg_block.x_codes        terminal  term_b2b_i1           code pairs (0,0), (1,1), (2,2), (3,0) and (3,3)
pz_config_cover.cg_block.x_codes        terminal  term_b2b_i2           code pair (1,2)
pz_config_cover.cg_block.x_codes        terminal  term_b2b_i4           code pair (0,3)
pz_config_cover.cg_block.x_codes        terminal  term_b2b_i8           code pair (2,0)
pz_config_cover.cg_block.x_codes        terminal  term_changes          code pairs (0,1), (0,2) and (1,0)
pz_config_cover.cg_block.x_codes        terminal  term_const_delay      code pair (2,1)
pz_config_cover.cg_block.x_codes        terminal  term_parity           code pairs (2,3) and (3,2)
pz_config_cover.cg_block.x_codes        terminal  term_codes            code pairs (1,3) and (3,1)
pz_config_cover.cg_block.cp_patterns    link      link_mixed            4, 8 and 16 patterns
pz_config_cover.cg_block.cp_patterns    terminal  term_changes          as above
pz_config_cover.cg_block.cp_rule        link      link_mixed            the competitor and the simplified rule
pz_config_cover.cg_block.cp_rule        terminal  term_changes          as above
pz_config_cover.cg_block.cp_iterations  terminal  term_changes          I = 1 to 8
pz_config_cover.c_delay_code_change     link      link_const_delay      two blocks in a row in constant-delay mode with
                                                                        different codes or shortening
pz_config_cover.c_delay_code_change     terminal  term_const_delay      as above
pz_config_cover.c_commit_at_start       link      link64_commit_race    a COMMIT write completes in the cycle of a block start
pz_config_cover.c_commit_at_start       terminal  term_commit_race      as above
pz_config_cover.c_lowered_after_wait    link      link_const_delay      a commit lowering the total waits over a block start
                                                                        and applies at a later one
pz_fifo_cover.c_fifo_full               link      link64_backpressure   the output FIFO is full and no beat leaves
pz_fifo_cover.c_fifo_full               terminal  term_backpressure     as above
pz_output_cover.c_stall_absorbed        link      link64_backpressure   a beat held by the sink for 63 cycles or more is taken
pz_output_cover.c_stall_absorbed        terminal  term_backpressure     as above
pz_output_cover.c_cut_first             link      link64_backpressure   an overrun drops a block at its first beat
pz_output_cover.c_cut_first             terminal  term_backpressure     as above
pz_output_cover.c_cut_middle            link      link64_backpressure   an overrun cuts a frame after its first beat
pz_output_cover.c_cut_middle            terminal  term_backpressure     as above
pz_output_cover.c_cut_last              link      link64_backpressure   an overrun cuts a frame at its last beat
pz_output_cover.c_cut_last              terminal  term_backpressure     as above
pz_encoder_cover.c_info_gap             link      link64_enc_gaps       ``s_axis_info_tvalid`` is low inside an encoder block
pz_encoder_cover.c_info_sob_in_block    link      link_enc_dr14         a start-of-block is presented inside an encoder block
pz_soft_cover.c_soft_gap                link      link_soft             an E8 lane takes its soft value from a measured gap
pz_soft_cover.c_soft_beta               link      link_soft             an E8 lane of a line with a codeword takes beta
pz_soft_cover.c_soft_gamma              link      link_soft             an E8 lane takes gamma (simplified rule, zero syndrome)
pz_soft_cover.c_soft_no_codeword        link      link_soft             E8 decodes a line where no pattern yields a codeword
pz_soft_cover.c_soft_sign_flip          link      link_soft             an E8 soft value has the sign opposite to its decision
pz_soft_port_cover.c_soft_plus_max      link      link_soft             a soft field of +63 leaves on ``m_axis``
pz_soft_port_cover.c_soft_minus_max     link      link_soft             a soft field of -63 leaves on ``m_axis``
pz_soft_port_cover.c_soft_sign_differs  link      link_soft             a soft field leaves with the sign opposite to its bit
pz_soft_port_cover.c_soft_cut_last      link      link64_backpressure   the last beat of a cut frame leaves with soft fields
pz_soft_port_cover.c_soft_one_bit       link      link_soft             a whole one-beat frame has soft in lane 0 only, the
                                                                        one information bit of maximum shortening on both axes
pz_comb_cover.c_comb_sum                link      link64_comb_rules     a block is combined under the sum rule
pz_comb_cover.c_comb_sum                terminal  term_comb_rules       as above
pz_comb_cover.c_comb_mean               link      link64_comb_rules     a block is combined under the mean rule
pz_comb_cover.c_comb_mean               terminal  term_comb_rules       as above
pz_comb_cover.c_missed_free             link      link64_comb_miss      a combine request misses because its buffer is FREE
pz_comb_cover.c_missed_free             terminal  term_comb_refused     as above
pz_comb_cover.c_missed_filling          link      link64_comb_miss      a combine request misses because its buffer is FILLING
pz_comb_cover.c_missed_header           link      link64_comb_miss      a combine request finds its buffer HELD with another
                                                                        code or shortening
pz_comb_cover.c_refused                 terminal  term_comb_refused     a combine request names an index of 4 to 7
pz_comb_cover.c_miss_counted            link      link64_comb_miss      a missed block's input completes and is counted
pz_comb_cover.c_miss_counted            terminal  term_comb_refused     a refused block's input completes and is counted
pz_comb_cover.c_kept                    link      link64_comb_rules     a block that took a buffer fails its final check
pz_comb_cover.c_kept                    terminal  term_comb_exhaust     as above
pz_comb_cover.c_taken_passed            link      link64_comb_rules     a block that took a buffer passes, and frees it
pz_comb_cover.c_taken_passed            terminal  term_comb_refused     as above
pz_comb_cover.c_not_kept                link      link64_comb_exhaust   a block with keep set fails with no buffer taken
pz_comb_cover.c_not_kept                terminal  term_comb_exhaust     as above
pz_comb_cover.c_none_free               link      link64_comb_exhaust   a block with keep set finds no buffer FREE at its take
pz_comb_cover.c_none_free               terminal  term_comb_exhaust     as above
pz_comb_cover.c_all_held                link      link64_comb_exhaust   every buffer is HELD
pz_comb_cover.c_all_held                terminal  term_comb_exhaust     as above
pz_comb_cover.c_combined_taken          link      link64_comb_again     a combined block takes a buffer at its last
                                                                        half-iteration
pz_comb_cover.c_reported_held           link      link64_comb_rules     a kept block's frame starts and its buffer becomes HELD
pz_comb_cover.c_reported_held           terminal  term_comb_exhaust     as above
pz_comb_cover.c_dropped_frees           link      link64_comb_overrun   a kept block's frame is dropped whole at overrun
pz_comb_cover.c_read_aborted            link      link64_comb_abort     a block aborts during its combining read
pz_comb_cover.c_read_aborted            terminal  term_comb_abort       as above
pz_comb_cover.c_release_held            link      link64_comb_exhaust   COMB_RELEASE frees a HELD buffer that is not being read
pz_comb_cover.c_release_held            terminal  term_comb_exhaust     as above
pz_comb_cover.c_release_deferred        link      link64_comb_release   COMB_RELEASE names a buffer during its combining read
pz_comb_cover.c_release_deferred        terminal  term_comb_abort       as above
pz_comb_chk.c_combined_beat             link      link64_comb_rules     a combined beat leaves the combining unit and is checked
                                                                        against the R kept for its position
pz_comb_chk.c_combined_beat             terminal  term_comb_rules       as above
pz_comb_cover.c_reset_held              link      link64_comb_reset     reset is asserted while a buffer is HELD
pz_comb_cover.c_reset_held              terminal  term_comb_reset       as above
pz_config_cover.cg_block.cp_row_t2      link      link_t2               every t = 2 code of the build is a block's row code
pz_config_cover.cg_block.cp_row_t2      terminal  term_t2_codes         as above
pz_config_cover.cg_block.cp_col_t2      link      link_t2               every t = 2 code of the build is a block's column code
pz_config_cover.cg_block.cp_col_t2      terminal  term_t2_codes         as above
pz_config_cover.cg_block.x_t            link      link_t2               every pair of row t and column t, so a block mixes
                                                                        t = 1 and t = 2 both ways
pz_config_cover.cg_block.x_t            terminal  term_t2_codes         as above
pz_config_cover.c_t_change              link      link_t2               two completed blocks in a row differ in the t of a code
pz_config_cover.c_t_change              terminal  term_t2_codes         as above
pz_config_cover.c_t_back_to_back        link      link_t2               as c_t_change, with the second block starting T cycles
                                                                        after the first, so ready was never low between them
pz_engine_cover.c_t2_max_shortening     link      link_t2               a line of a t = 2 code with s = k - 1 enters an engine
pz_engine_cover.c_t2_max_shortening     terminal  term_t2_codes         as above
pz_engine_cover.c_t2_tied_lrp           link      link_t2               the fourth and fifth smallest reliabilities of a t = 2
                                                                        line entering an engine are equal
pz_engine_cover.c_t2_tied_lrp           terminal  term_t2_codes         as above
pz_engine_cover.c_t2_saturated_line     link      link_t2               c_saturated_line on a line of a t = 2 code
pz_engine_cover.c_t2_saturated_line     terminal  term_t2_codes         as above
pz_decode_cover.c_t2_no_codeword        link      link_t2               no pattern of a t = 2 line yields a codeword
pz_decode_cover.c_t2_no_codeword        terminal  term_t2_codes         as above
pz_decode_cover.c_t2_on_flipped_lrp     link      link_t2               a correction of a valid t = 2 pattern falls on an LRP
                                                                        that the pattern flips, and removes the flip
pz_decode_cover.c_t2_on_flipped_lrp     terminal  term_t2_codes         as above
pz_decode_cover.c_t2_shortened          link      link_t2               a t = 2 pattern locates a position below s and is
                                                                        rejected
pz_decode_cover.c_t2_shortened          terminal  term_t2_codes         as above
pz_decode_cover.c_t2_s1_zero_s3         link      link_t2               a t = 2 pattern with S1 = 0 and S3 not 0 is rejected
pz_decode_cover.c_t2_s1_zero_s3         terminal  term_t2_codes         as above
pz_decode_cover.c_t2_trace_one          link      link_t2               a t = 2 pattern whose c has trace 1 is rejected
pz_decode_cover.c_t2_trace_one          terminal  term_t2_codes         as above
pz_decode_cover.c_t2_single_even        link      link_t2               a valid t = 2 pattern corrects one located error with
                                                                        even parity, then n-1
pz_decode_cover.c_t2_single_even        terminal  term_t2_codes         as above
pz_decode_cover.c_t2_pair               link      link_t2               a valid t = 2 pattern corrects two located errors
pz_decode_cover.c_t2_pair               terminal  term_t2_codes         as above
pz_decode_cover.c_t2_pair_odd           link      link_t2               a t = 2 pattern locates two errors with odd parity and
                                                                        is rejected
pz_decode_cover.c_t2_pair_odd           terminal  term_t2_codes         as above
pz_decode_cover.c_t2_same_codeword      link      link_t2               two valid patterns of a t = 2 line have the same flips
pz_decode_cover.c_t2_same_codeword      terminal  term_t2_codes         as above
pz_input_cover.c_t2_abort_then_good     link      link_t2               c_abort_then_good after the abort of a block with a
                                                                        t = 2 code
pz_input_cover.c_t2_abort_then_good     terminal  term_t2_errors        as above
pz_output_cover.c_t2_cut_middle         link      link_t2               an overrun cuts a frame of a t = 2 block after its first
                                                                        beat
pz_output_cover.c_t2_cut_middle         terminal  term_t2_errors        as above
pz_output_cover.c_t2_cut_first          terminal  term_t2_errors        an overrun drops a t = 2 block at its first beat
pz_rel.c_cd_two_corrections             link      link_t2               the decision Cd flips two positions outside the LRPs
pz_rel.c_cd_two_corrections             terminal  term_t2_codes         as above
pz_rel.c_slot1_gap_competitor           link      link_t2               a slot 1 correction carries a reliability entry under
                                                                        the competitor rule
pz_rel.c_slot1_gap_competitor           terminal  term_t2_codes         as above
pz_rel.c_slot1_gap_simplified           link      link_t2               as above, under the simplified rule
pz_rel.c_slot1_gap_simplified           terminal  term_t2_codes         as above
pz_rel.c_shared_same_slot               link      link_t2               two patterns correct one position in the same slot
pz_rel.c_shared_same_slot               terminal  term_t2_codes         as above
pz_rel.c_shared_cross_slot              link      link_t2               two patterns correct one position in different slots
pz_rel.c_shared_cross_slot              terminal  term_t2_codes         as above
pz_rel.c_flip_copy                      link      link_t2               another pattern's correction entry carries a flip of Cd
pz_rel.c_flip_copy                      terminal  term_t2_codes         as above
======================================  ========  ====================  ========================================================

The terminal build has no encoder, and the rule on lowering the total
belongs to the link build only (Penzance-TPC specification, section 9.3).
Soft output exists in the link build only. A soft value whose sign
differs from its hard bit can occur where F is the constant beta and R'
opposes the decision (Penzance-TPC specification, section 4), and
``link_soft`` reaches it at the port as well as in E8.
Saturation of R' and W is sought in the link build alone, because both
builds run the same engine and only the link case sets the parameters that
reach it. A combine request is refused only in the terminal build, because
the three-bit index of the link build always names one of its eight
buffers. The header and FILLING misses, a combined block kept again and a
kept frame dropped at overrun are sought in the link build alone, because
both builds hold the same ``pz_comb`` and only the link cases reach them.

2.3 Soft combining
------------------

The combining tests send blocks that fail their final check on the model,
drawn again from the case's seed until they fail, and keep them. Their
retransmissions are the same code array over new noise. Every outcome, the
buffer taken, the status word and each COMB_HELD, COMB_MISSES and NOT_KEPT
read come from the model, and each case also fails to generate unless the
model gives the outcomes, buffers and register values that the case is
built for. The final check of a block completes in one of 8 cycles, so a
case keeps every combining start, take, release and register read at least
12 cycles from a state change whose cycle that window leaves open.

The tests are listed below. The link cases run on the link top at
N_MAX = 64, except the two that need the (128,120) code (section 4.2).

======================  ============================================================
Test                    Stimulus
======================  ============================================================
link64_comb_rules       four failed blocks kept and one passing block with keep set,
                        then retransmissions over 2,000 cycles after the frames, two under
                        the sum rule and two under the mean rule
link64_comb_exhaust     nine failed blocks with keep set, so the ninth is not kept,
                        releases of two buffers, the lowest taken again, and a release
                        of a buffer while it fills
link64_comb_miss        misses on a FREE buffer, on a FILLING buffer (retransmission
                        before the frame), on other shortening and on another code,
                        a miss that aborts, and a hit on the untouched buffer
link64_comb_abort       a retransmission cut by a gap and sent again, and one cut by
                        the start-of-block of its own second copy
link64_comb_release     a release during a read that aborts, in the start cycle of a
                        read that aborts, during a read that completes, and of an
                        idle HELD buffer
link64_comb_overrun     kept blocks whose frames are dropped at their first beat and
                        cut in the middle by sink stalls
link64_comb_reset       reset during a combining read with two buffers HELD, a
                        COMB_HELD read in the first cycle after it and a request that
                        then misses
link64_comb_again       combined blocks that fail again and are kept, once in the
                        buffer they free and once in a lower buffer released between
                        two takes, and a third copy combined with the second
link64_comb_saturation  a retransmission at full scale with the sign of the kept R on
                        every lane, -16 on some, so that the sum saturates everywhere
link_comb_shortening    kept and combined blocks at maximum shortening of every code,
                        under both rules
link_comb_mixed         back-to-back blocks of eight code shapes with keep, combine,
                        missed and plain requests, the input always ready
term_comb_rules         four failed blocks kept, then combined under the sum and the
                        mean rule
term_comb_exhaust       five failed blocks with keep set, NOT_KEPT read and cleared, and
                        releases
term_comb_refused       requests on indices 4 to 7, a miss on a FREE buffer and a
                        refused block that aborts
term_comb_abort         a retransmission aborted and sent again, and a release during
                        a read that aborts
term_comb_reset         reset with two buffers HELD, a COMB_HELD read in the first cycle
                        after it and a request that then misses
======================  ============================================================

The unit testbench of ``pz_comb`` runs at three sizes: N_MAX = 128 with
eight buffers (comb), N_MAX = 256 with four (comb_term) and N_MAX = 64
with eight (comb_64). At N_MAX = 64 the store's row group is one bit
wide, a width that neither shipped size uses.

2.4 Double-error-correcting components
--------------------------------------

The t = 2 codes are run at both tops against the model, which decodes t = 2
lines by the case table of the Penzance-TPC specification, section 17.3. The
model's component hard decoder, its encoder and its generator polynomials
are checked against the galois library's BCH codes of designed distance 5
with the parity rule of section 17.5, and its line decoder against a
brute-force Chase search, in the model tests.

The link case ``t2`` and the terminal case ``t2_codes`` decode every block of
the case in the model as well and follow each line of a t = 2 code through
every half-iteration. They fail to generate unless the rows and the columns of
the case reach each line case of the table below, and they print how many
lines reached each. Saturation is sought in columns only, because its
parameters act from the second half-iteration.

=================  ==========================================================
Line case          Reached when
=================  ==========================================================
on_flipped_lrp     a correction of a valid pattern falls on an LRP that the
                   pattern flips, so the flip is removed
shortened          the case table locates a position below s, and the pattern
                   is rejected
s1_zero_s3         a pattern has S1 = 0 and S3 not 0, and is rejected
trace_one          a pattern's c has trace 1, and it is rejected
single_even        a valid pattern locates one error with even parity, so
                   position n-1 is corrected after it
pair               a valid pattern locates two errors
pair_odd           two errors are located with odd parity, and the pattern is
                   rejected
same_codeword      two valid patterns of a line have the same flip set
tied_lrp           the fourth and fifth smallest reliabilities of a line are
                   equal, so the lower position is chosen
no_codeword        no pattern of a line yields a codeword
saturated          every unshortened position of a line has R' at 63 in
                   magnitude and leaves with W at 31 in magnitude
=================  ==========================================================

The tests and what each reaches are listed below. Every block of every test
is checked to the cycle and bit by bit, with its status word and tag, and
the link top's soft fields.

===============  ================================================================
Test             Stimulus
===============  ================================================================
link_t2          42 back-to-back blocks, one commit before each. The first 29
                 run every t = 2 code of the link build as row and as column
                 code, t = 1 rows with t = 2 columns and the reverse, t = 1
                 blocks directly before and after t = 2 blocks, and s = k - 1 of
                 each t = 2 code. Low-SNR blocks of (32,21), (64,51) and
                 (128,113) with and without shortening, at 4, 8 and 16 patterns
                 and both rules, and clean (32,21) blocks with the saturating
                 parameters of link64_saturation follow, and the lines of all of
                 them reach every line case above. Input ready is checked high
                 in every cycle, and each of these frames leaves at t0 + L_LINK
                 with no gap. Then aborts of t = 2 blocks by a gap and by a
                 start-of-block, each followed directly by a good block of
                 another code, a frame of (64,51)^2 cut in its middle, and
                 encoder blocks of t = 2 and mixed settings looped into the
                 decoder with and without noise. Back-to-back encoder blocks run
                 alongside, and their column parity rows must hold the waiting
                 information input
term_t2_codes    seven configurations, each committed after the drain: every
                 t = 2 code of the terminal build unshortened and at s = k - 1,
                 (256,239) columns of 256 positions among them, t = 1 rows with
                 t = 2 columns and the reverse, a t = 2 block directly before and
                 after a t = 1 block, low-SNR groups at 4, 8 and 16 patterns,
                 both rules and 1 and 2 iterations, and clean (32,21) blocks with
                 the saturating parameters. The lines of all of them reach every
                 line case above, and every frame leaves at its own L_TERM
term_t2_errors   aborts at the first, a middle and the last beat of (64,51) by
                 (128,113) blocks, each followed directly by a good block, and
                 five frames of (64,51)^2, the second cut in the middle and the
                 fourth dropped at its first beat, so that a frame follows
                 the dropped one
===============  ================================================================

The cases that the t = 2 codes must reach at both tops are listed below,
with the test that runs each and the cover point of section 2.2 that shows
it reached in the design. A terminal block waits for the pipeline to drain
before a new configuration, so a change of t there is checked for its own
latency and not back to back.

=================================  ==============  ==============  ====================================
Case                               Link            Terminal        Cover point
=================================  ==============  ==============  ====================================
every t = 2 code, row and column   link_t2         term_t2_codes   ``cg_block.cp_row_t2``,
                                                                   ``cg_block.cp_col_t2``
t = 1 and t = 2 in one block       link_t2         term_t2_codes   ``cg_block.x_t``
change between t = 1 and t = 2     link_t2         term_t2_codes   ``c_t_change``, and
                                                                   ``c_t_back_to_back`` (link)
s = k - 1                          link_t2         term_t2_codes   ``c_t2_max_shortening``
tied LRPs                          link_t2         term_t2_codes   ``c_t2_tied_lrp``
line with no codeword              link_t2         term_t2_codes   ``c_t2_no_codeword``
R' and W saturated                 link_t2         term_t2_codes   ``c_t2_saturated_line``
abort, then a good block           link_t2         term_t2_errors  ``c_t2_abort_then_good``
overrun                            link_t2         term_t2_errors  ``c_t2_cut_middle``, and
                                                                   ``c_t2_cut_first`` (terminal)
correction on a flipped LRP        link_t2         term_t2_codes   ``c_t2_on_flipped_lrp``
located position shortened         link_t2         term_t2_codes   ``c_t2_shortened``
S1 = 0 with S3 not 0               link_t2         term_t2_codes   ``c_t2_s1_zero_s3``
trace 1                            link_t2         term_t2_codes   ``c_t2_trace_one``
one error with even parity         link_t2         term_t2_codes   ``c_t2_single_even``
two errors, even and odd parity    link_t2         term_t2_codes   ``c_t2_pair``, ``c_t2_pair_odd``
two patterns, one codeword         link_t2         term_t2_codes   ``c_t2_same_codeword``
=================================  ==============  ==============  ====================================

The engine testbenches run the t = 2 codes of their size (hi_engine_32 the
code (32,21), hi_engine the codes up to (128,113) and hi_engine_256 all
four) and check every output beat against the model in its cycle. Each
t = 2 code runs noisy lines at 4, 8 and 16 patterns under both rules, tied
least reliable values, lines without a codeword and saturated lines. Each
code, rule and pattern count also gets a line whose patterns reach each
outcome of the table below. The generator fails when a line misses its
outcome, or when no line of a code ties the fourth and fifth smallest
reliabilities.

======================================  ==============================================
Engine line case                        Reached when
======================================  ==============================================
located position on a flipped LRP       a correction falls on an LRP that the pattern
                                        flips
located position shortened              a pattern locates a position below s
S1 = 0 with S3 not 0                    a pattern has S1 = 0 and S3 not 0
c of trace 1                            a pattern's c has trace 1
one error with even parity              a valid pattern corrects X = S1 and n-1
two patterns giving the same codeword   two valid patterns have the same flip set
two errors located                      a valid pattern corrects two positions
two errors with odd parity              a pattern of the two-error case has odd parity
                                        and is rejected
zero syndrome with odd parity           a valid pattern corrects n-1 alone
======================================  ==============================================

The pattern decoder testbench (tp_dec) runs lines of every code at N_MAX =
32, 128 and 256 against the model's 16 candidates, and ``tpd_locator`` runs
every (S1, S3, parity) of every t = 2 code, each at a shortening of 0,
k - 1 or one drawn between them.

A COMMIT that names a code larger than the top's N_MAX, of either t, is
refused in ``link_const_delay``, ``link64_const_delay``, ``term64_const_delay``
and ``link32_const_delay`` (``make test-long``), and one with a t = 2
shortening of k in the three link cases. ``link_enc_dr14`` refuses an ENC_COMMIT of both kinds.

The link testbench checks the encoder's input against the column parity
rows. For a block whose successor's information is already waiting, it takes
the cycles in which the block's column parity beats leave ``m_axis_code``,
less two at the start and ten at the end for the encoder's pipeline. The
information source must be valid in each of these cycles, and at most three
information beats, the encoder's buffer, may be accepted in them. A block
of (128,120) rows over (128,113) columns gives a window of 48 cycles, and
one of (128,113) rows shortened by 64 over (64,51) columns a window of 14.

2.5 Early termination
---------------------

Early termination is tested at the terminal top against the model, which
decides the stopping rule of the Penzance-TPC specification, section 18.2,
on every column pass and runs the later passes of a terminated block as
bypass passes. Every case names, for each block it sends, the iteration at
which the block's stopping check first passes (or none before I), and its
generator draws noise from the case's seed until the model gives that
iteration. Every case with terminated blocks but term64_et_short and
term64_et_comb also holds at least one block whose decisions at termination
differ from those of the same block decoded over all I iterations, so that
a top that never stops gives other data there. Those blocks are decoded
under the competitor rule, because the simplified rule seldom moves a
decision once the block is a codeword. A case also fails to generate unless the model reaches every
condition that the case is named for, by the conditions of its cover point
below. Each frame is checked in its cycle with the iterations field of
``m_axis_tuser`` (bits 100 to 97), the status word and tag, and every case
reads ET_BLOCKS and ET_BYPASSES with the other counters at its end. The
cases of several blocks back to back also read DECODE back after each
COMMIT, with ``et_enable`` and ET_MIN in bits 20 and 27 to 24. Every
terminal case, those written before termination included, does the same
with termination off, where the field is I and both counters read zero.
The link top testbench checks the field at 4 on every first beat.

The cases are listed below. Each runs in Verilator and in the simulator.
All but one run at N_MAX = 64, and every first beat leaves at its block's
natural latency, except the frames that a stall delays in term64_et_overrun
and the blocks that the reset of term64_et_reset removes. The back-to-back cases send a number of blocks that
fills whole rounds of K slots after the first, so that their starts also
measure the input rate against 32/(2I).

======================  ============================================================
Test                    Stimulus
======================  ============================================================
term64_et_first         (64,57)^2 at I = 4, two blocks that terminate after
                        iteration 1 and one after iteration 2
term64_et_late          (64,57)^2 at I = 3, two blocks that terminate after
                        iteration 2
term64_et_never         (32,26)^2 at I = 3, termination on, two blocks whose check
                        never passes and one that terminates after iteration 1
term64_et_min           (32,26)^2 at I = 5 and ET_MIN = 3, blocks whose check first
                        passes after iteration 1 or 2, which run three iterations
term64_et_off           (32,26)^2 at I = 3, termination off with ET_MIN = 0, blocks
                        whose check passes after iteration 1 or 2
term64_et_b2b_i2        (32,26)^2 at I = 2 (T = 32, K = 3), seven blocks back to
                        back, terminated and full in turn, input rate measured
term64_et_b2b_i3        (64,57)^2 at I = 3 (T = 128, K = 2), five blocks, as above
term64_et_b2b_i8        (32,26)^2 at I = 8, seven blocks, those terminating after
                        iteration 1, 2 or 3 between full ones, as above
term_et_b2b_t2048       (256,247)^2 at I = 2 (T = 2,048, K = 2) on the top at
                        N_MAX = 256, a full block between two terminated ones
term64_et_t2            (32,21) rows over (64,51) columns at I = 3, blocks that
                        terminate after iteration 1 and 2 and one that runs full
term64_et_change        terminated (32,26)^2 blocks, ET_BLOCKS and ET_BYPASSES
                        cleared by writes and read as zero, then a COMMIT of (64,57)
                        rows shortened by 9 over (32,26) columns shortened by 3 at
                        I = 2, applied after the drain
term64_et_overrun       three terminated (64,57)^2 blocks at I = 3, the third cut at
                        its middle beat by a sink stall
term64_et_reset         two (32,26)^2 blocks at I = 8 that terminate after iteration
                        1, reset halfway through the first one's bypass passes while
                        both are in bypass, then a terminated block at I = 3
term64_et_comb          (32,26)^2 at I = 4, a failed block kept, its retransmission
                        combined and terminated, which frees the buffer, and a
                        terminated block with keep set, which is not kept
term64_et_short         (32,26) rows over (64,57) columns, both at s = k - 1, two
                        blocks that terminate after iteration 1
term64_et_refused       COMMITs with termination on and ET_MIN of 0 and of 9, each
                        refused with CFG_ERROR, blocks after them on the previous
                        configuration, then ET_MIN = 8 at I = 4 accepted, where no
                        block terminates
======================  ============================================================

``pz_et_cover`` takes the transfers of ``m_axis`` with the expected frame's
model facts (I, the first passing check, the enable, ET_MIN, t = 2 codes,
maximum shortening, T and whether the block starts one block time from a
block of the other kind), the model's bypass intervals, the COMMITs that the
model refuses for ET_MIN, and ``irq``. Its cover points are listed below.
The frame's iterations field in each is the one seen at the port.

======================================  ========  ====================  ========================================================
Cover point                             Build     Test                  Reached when
======================================  ========  ====================  ========================================================
pz_et_cover.c_et_after_first            terminal  term64_et_first       a frame of a block at I >= 2 reports one iteration
pz_et_cover.c_et_after_last_chance      terminal  term64_et_late        a frame of a block at I >= 3 reports I - 1 iterations
pz_et_cover.c_et_never                  terminal  term64_et_never       termination is on, no check passes before I and the
                                                                        frame reports I
pz_et_cover.c_et_min_held               terminal  term64_et_min         the check first passes before ET_MIN and the frame
                                                                        reports ET_MIN
pz_et_cover.c_et_off                    terminal  term64_et_off         termination is off, a check passes before I and the
                                                                        frame reports I
pz_et_cover.c_et_b2b_i2                 terminal  term64_et_b2b_i2      a terminated block starts one block time from a full
                                                                        one, at I = 2
pz_et_cover.c_et_b2b_i3                 terminal  term64_et_b2b_i3      as above, at I = 3
pz_et_cover.c_et_b2b_i8                 terminal  term64_et_b2b_i8      as above, at I = 8
pz_et_cover.c_et_b2b_t32                terminal  term64_et_b2b_i2      as above, at T = 32
pz_et_cover.c_et_b2b_t2048              terminal  term_et_b2b_t2048     as above, at T = 2,048
pz_et_cover.c_et_t2                     terminal  term64_et_t2          a block with a t = 2 code terminates
pz_et_cover.c_et_change                 terminal  term64_et_change      the first frame of a new configuration follows a
                                                                        terminated block's frame
pz_et_cover.c_et_overrun                terminal  term64_et_overrun     a terminated block's frame is cut by an overrun
pz_et_cover.c_et_reset_in_bypass        terminal  term64_et_reset       reset is asserted while the model has a block in a
                                                                        bypass pass
pz_et_cover.c_et_combined               terminal  term64_et_comb        a combined block terminates
pz_et_cover.c_et_max_shortening         terminal  term64_et_short       a block with both codes at s = k - 1 terminates
pz_et_cover.c_et_refused_min_zero       terminal  term64_et_refused     irq rises after a COMMIT with ET_MIN = 0 refused
pz_et_cover.c_et_refused_min_high       terminal  term64_et_refused     irq rises after a COMMIT with ET_MIN = 9 refused
======================================  ========  ====================  ========================================================

The pass schedule checker ``pz_lat_pass_chk`` is bound to ``pz_term_seq`` in
every terminal test, and ``pz_term_ran_chk`` fails a test whose checker ran
no cycle out of reset. The testbench prints the checker's cycle count, so
the cases at I = 2 and I = 8 with terminated blocks (term64_et_b2b_i2,
term64_et_b2b_i8 and term_et_b2b_t2048) show it running over their bypass
passes.

2.6 Aborts at the engine output
-------------------------------

An abort reaches E1 L_COMB cycles after the formatter signals it, and E1
gives a block's first output beat L_FMT + L_COMB + L_ENG cycles after the
block's start (Penzance-TPC specification, sections 6.2 and 16.5). A block
cut after n beats has therefore written n - L_FMT - L_ENG + 1 beats into T1,
and a block cut after exactly L_FMT + L_ENG beats is aborted in the cycle in
which its first beat leaves E1. At N_MAX = 128 that is 34 beats.

The test link_abort_first_out runs on the link top at N_MAX = 128 with
(32,26) rows over (64,57) columns (CODE = 0x00010000, T = 64, one beat per
row) and every other register at its reset value. Its groups are listed
below. Each group is followed by two whole blocks, and the first block of
each group starts in the cycle after the last beat of the group before.

================================  ==============================  =================================
Group                             First block                     Second block
================================  ==============================  =================================
opening group                     cut by a gap after 62 beats     starts 99 cycles after the first,
                                  (29 rows in T1)                 cut by a gap after 34 beats
sweep by gap, 10 groups           cut by a gap after 62 or 63     starts 99 cycles after the first,
                                  beats (29 or 30 rows in T1)     cut by a gap after 32 to 36 beats
sweep by start-of-block,          cut by the second block's       cut after 32 to 36 beats by the
10 groups                         start after 62 or 63 beats      start of the next block
================================  ==============================  =================================

Every frame is checked in its cycle with its status word and soft fields,
and BLOCKS, ABORTS, ABORT_TAG and IRQ_STATUS are read against the model at
the end. The generator stops unless the model aborts exactly the planned
blocks after the planned beat counts, and unless the model's L_FMT + L_ENG
at N_MAX = 128 is 34. ``pz_input_cover.c_abort_first_out`` shows the
condition of the opening group reached in the design.

2.7 Terminal aborts and total reads
-----------------------------------

Two cases on the terminal top at N_MAX = 256 test an abort that reaches the
engine together with the block's first output beat, and the ACTIVE_TOTAL read
just after a start that applies a commit.

A block aborted after exactly L_FMT + L_ENG beats, 38 at this size
(Penzance-TPC specification, sections 1 and 13.3), is aborted at the engine
in the cycle in which its first output beat sits in the engine's output
register, and that beat is delivered (specification, section 5.4). The
generator takes L_FMT and L_ENG from the model and stops if their sum is not
the 38 of the case file. A block aborted after a beats has written
a - 37 pass-0 output beats, or none below 38. In term_abort_first_out each
beat of pass 0 is a whole row, because the row code is (32,26).

ACTIVE_TOTAL is the total in force, or LATENCY when constant delay is off,
and a read set up within 5 cycles of a start that applies a commit returns
the value before the commit (Penzance-TPC interface, sections 4.1 and 4.7).
Each read of term_active_total set up in the start cycle S up to S+5
therefore expects 3,604, and every later read 2,796.

The cases are listed below. Each frame, its cycle, status word and tag,
``s_axis_tready`` in every cycle and every register read, the counters and
the last aborted tag at the end included, are compared with the model.

======================  ============================================================
Test                    Stimulus
======================  ============================================================
term_abort_first_out    (32,26) rows over (64,57) columns at I = 1 (T = 64, K = 2),
                        every other field at its reset value. Rounds of four blocks
                        from an idle decoder: X aborted by a gap, Y started 52
                        cycles after X and aborted by a gap or by a start-of-block,
                        then Z and W whole. The first round has X cut after 44
                        beats and Y after 38 by a start-of-block, which is accepted
                        in the next cycle as Z. Then X cut after 44 and after 45
                        beats (7 and 8 written beats) meets Y cut after 36 to 40
                        beats by either kind of abort, 21 rounds in all
term_active_total       (32,26)^2 at I = 1 in constant-delay mode with TOTAL 3,604,
                        then a COMMIT of (32,21) rows over (32,26) columns at I = 2
                        with constant delay off (L_TERM 2,796), applied at the
                        start S of the next block after the drain. ACTIVE_TOTAL is
                        read with its setup at S+1, S+3, S+5, S+7 and S+60, and in
                        a second round at S+2, S+4 and S+6
======================  ============================================================

``pz_term_cover`` takes from the model the cycles of these aborts, the cycles
of starts that apply a commit leaving constant delay and the frames of the
blocks that follow the aborts. It observes the ``s_axis`` handshake, the APB
request and the transfers of ``m_axis``. Its cover points are listed below.

======================================  ========  ====================  ========================================================
Cover point                             Build     Test                  Reached when
======================================  ========  ====================  ========================================================
pz_term_cover.c_abort_first_out_gap     terminal  term_abort_first_out  a gap aborts a block after L_FMT + L_ENG beats, and the
                                                                        block before it was aborted with an odd count of
                                                                        written beats
pz_term_cover.c_abort_first_out_start   terminal  term_abort_first_out  as above, by a start-of-block with ``s_axis_tready`` low
pz_term_cover.c_frame_after_first_out   terminal  term_abort_first_out  the frame of the first block started after such an
                                                                        abort begins
pz_term_cover.c_total_read_next         terminal  term_active_total     ACTIVE_TOTAL is read with its setup in the cycle after a
                                                                        start that applies a commit leaving constant delay
pz_term_cover.c_total_read_settle       terminal  term_active_total     as above, with the setup five cycles after the start
======================================  ========  ====================  ========================================================

3 Line and branch coverage
==========================

``make coverage`` merges Verilator's line and branch points of every test
and fails when either falls below 90 % of the RTL or when a cover point of
section 2.2 is not reached. It lists every point not hit. Code that is left
out of the figures is listed in ``dv/coverage_exclusions.list``, each line
with its reason. The testbenches, checkers and proof harnesses are left
out, and so are Verilator's own library classes, the simulation models of
the macros, the assertion sections of the RTL and the functions that run
only at elaboration.

4 Reduced-size link top
=======================

A link top can be built below (128,120), and its latency constants then
follow its own N_MAX. The link top testbench takes N_MAX as a parameter.
``tb_link_top_n64`` runs it at N_MAX = 64, where the top holds the codes
(32,26) and (64,57), and ``tb_link_top_n32`` at N_MAX = 32, where it holds
(32,26) alone. The model takes B_MAX, T_MAX, L_ENG, L_TP, L_OUT, the natural
latency and P_MAX of the size from the Penzance-TPC specification, section
6.2, and writes the cases of ``dv/tests/cases/link_n64.json`` and
``link_n32.json``. A case at N_MAX = 32 also carries the natural latency
that the specification's table gives, and its generator stops if the
model's formula gives another. Every output beat is checked against the
model to the cycle, so a frame that leaves one cycle early or late fails.

4.1 Tests
---------

The tests at the reduced sizes are listed below. The link cases that need
no (128,120) or (128,113) code run at N_MAX = 64, where the pipeline is 1,434
cycles long instead of 4,622 (section 4.2). The two tests at N_MAX = 32 run
in ``make test-long`` only.

======================  ============================================================
Test                    Stimulus
======================  ============================================================
link64_b2b              back-to-back blocks over every change between the four
                        code pairs, with new shortening up to k - 1, pattern count,
                        rule and parameters on every block
link64_const_delay      constant-delay mode entered, raised to L_LINK + P_MAX with
                        a code change on every block, refused totals and codes
                        above N_MAX, a lowered total held over back-to-back
                        blocks, and the mode left
link64_backpressure     random sink ready, a 64-beat stall absorbed, and stalls that
                        drop a frame at its first beat and cut frames at the
                        middle and last beat
link64_params           12 back-to-back (32,26)^2 blocks, each with its own
                        committed pattern count, rule and parameters, one of them
                        sent at -1 dB
link64_sob_storm        a start-of-block on every beat for 300 cycles, then good
                        blocks with their own tags
link64_commit_race      commits two cycles before a block start and in its cycle,
                        a commit replaced by a second one, a refused commit and a
                        shadow write after a commit
link64_reset            reset in mid-block, then a register read and a block at once
                        after it
link64_reset_traffic    reset while a frame leaves, a block enters and an encoder
                        block is cut inside its grid, then an access, a decoder
                        block and an encoder block in the first cycle after it
link64_saturation       clean (32,26)^2 blocks under the simplified rule, with
                        parameters that saturate R' and W on every position in E2
link64_enc_gaps         encoder blocks whose information stops for 3 to 30 cycles,
                        then a decoder block
link64_comb_*           the combining cases of section 2.3 that use (32,26) and
                        (64,57) only
link32_b2b              14 back-to-back (32,26)^2 blocks, each with a new shortening
                        pair up to k - 1 on either axis, pattern count, rule and
                        parameters, two of them failing the final check
link32_const_delay      constant-delay mode entered, raised to L_LINK + P_MAX over
                        blocks shortened to k - 1 on one or both axes, refused
                        totals and codes above N_MAX, a lowered total held over
                        back-to-back blocks, and the mode left
======================  ============================================================

Each of these runs in Verilator and in the simulator and measures the
natural latency of its top on every frame, 1,434 cycles at N_MAX = 64 and
602 cycles at N_MAX = 32.

4.2 Moved cases
---------------

The link cases below left the top at N_MAX = 128 in ``make test`` to keep
CI within its time. Each keeps its generator, its seeds, its checks and the
cover points of section 2.2, and runs again at N_MAX = 128 under its old
name in ``make test-long``, which runs ``dv/tests_long.list``. Every
feature and corner case of the requirements still runs at a top level in
``make test``. A case takes its cycles from the natural latency of its top,
and two combining cases take from their case files the timing of a window
that is shorter at N_MAX = 64.

=====================  =============================  ==============================================
Case                   To                             Why
=====================  =============================  ==============================================
link_b2b               link64_params                  (32,26) only
link_sob_storm         link64_sob_storm               (32,26) only
link_commit_race       link64_commit_race             (32,26) only
link_reset             link64_reset                   (32,26) only
link_reset_traffic     link64_reset_traffic           (32,26) blocks and (64,57) encoder rows
link_saturation        link64_saturation              (32,26) only
link_enc_gaps          link64_enc_gaps                (32,26) only
link_comb_rules        link64_comb_rules              (32,26) only
link_comb_exhaust      link64_comb_exhaust            (32,26) only. The nine blocks start 36
                                                      cycles apart instead of 32, so that no
                                                      take falls within 12 cycles of a frame
                                                      start, and the release of a FILLING buffer
                                                      comes 100 cycles after its take instead of
                                                      200, inside the 232 cycles that the buffer
                                                      fills at N_MAX = 64
link_comb_miss         link64_comb_miss               (32,26) and (64,57). The retransmission
                                                      that meets a FILLING buffer comes 100
                                                      cycles after the take instead of 300
link_comb_abort        link64_comb_abort              (32,26) only
link_comb_release      link64_comb_release            (32,26) only
link_comb_overrun      link64_comb_overrun            (32,26) only
link_comb_reset        link64_comb_reset              (32,26) only
link_comb_again        link64_comb_again              (32,26) only
link_comb_saturation   link64_comb_saturation         (32,26) only
link_backpressure      ``make test-long`` only        the same case as link64_backpressure, at
                                                      N_MAX = 128
link32_b2b             ``make test-long`` only        the top at N_MAX = 32 would be a third link
                                                      build in ``make test``
link32_const_delay     ``make test-long`` only        as above
=====================  =============================  ==============================================

5 Reduced-size terminal top
===========================

The terminal top testbench also takes N_MAX as a parameter, and
``tb_term_top_n64`` runs it at N_MAX = 64 with the checkers and cover
points of the shipped terminal top. At that size the top holds the codes
(32,26) and (64,57), and its block time T is 32, 64 or 128 cycles. The
model takes L_COMB, L_ENG, L_TP and L_OUT_T of the size from the
Penzance-TPC specification, sections 1, 8.5 and 13, so that

  L_TERM = 2 + 8 + (2I - 1)*K*T + 26 + 136 + 86 cycles,

with K = 3 at T = 32 and 2 otherwise, and P_MAX stays 65,536. It writes the
cases of ``dv/tests/cases/term_n64.json``. As in the terminal tests at
N_MAX = 256, every output beat, its tlast and its status word and tag are
checked against the model in their cycle, ``s_axis_tready`` in every cycle,
and the delay from each start to its frame's first beat against the
window's latency. LATENCY and ACTIVE_TOTAL reset to L_TERM of the reset
configuration at this size, 930 cycles.

The tests at N_MAX = 64 are listed below.

======================  ============================================================
Test                    Stimulus
======================  ============================================================
term64_b2b_i1           TOTAL, LATENCY and ACTIVE_TOTAL read after reset, then
                        back-to-back blocks at I = 1 of (32,26)^2, (64,57)^2,
                        (64,57) rows shortened by 20 over (32,26) columns,
                        (32,26) rows over (64,57) columns shortened by 32, and
                        both codes at maximum shortening, with the input rate
                        measured against 32/(2I)
term64_b2b_i2           the same at I = 2 over (64,57)^2, (32,26)^2 at maximum
                        shortening, and (32,26) rows over (64,57) columns
term64_b2b_i8           the same at I = 8 over (32,26)^2, (64,57)^2, and (64,57)
                        rows at maximum shortening over (32,26) columns
term64_changes          code, shortening, pattern count, rule, parameters and I
                        changed by a COMMIT while blocks are in flight, each
                        applied after the drain
term64_const_delay      totals refused above L_TERM + P_MAX and below L_TERM, codes
                        (128,120) and (256,247) refused, then one total, 21 cycles
                        above the largest L_TERM of the case
                        ((64,57)^2 at I = 8), held over (32,26)^2 at I = 1 and
                        (64,57) by (32,26) at I = 3
term64_abort            aborts by a gap and by a start-of-block at the first, a
                        middle and the last beat, each followed by a good block,
                        alone and behind a block in flight, at T = 32 and 64,
                        and beats outside a block at a free slot start
term64_backpressure     random sink ready, a 63-cycle stall absorbed, and stalls
                        that drop a frame at its first beat and cut frames at the
                        middle and last beat
======================  ============================================================

Each runs in Verilator and in the simulator. The natural latencies measured
on every frame of these tests are given below, each equal to the formula
above.

============  ===  ===  =====  =======
Code          I    T    K      L_TERM
============  ===  ===  =====  =======
(32,26)^2     1    32   3      354
(64,57)^2     1    128  2      514
(32,26)^2     2    32   3      546
(64,57)^2     2    128  2      1,026
(64,57)^2     8    128  2      4,098
(32,26)^2     8    32   3      1,698
============  ===  ===  =====  =======

6 Gate level
============

``make gatelevel`` synthesizes the terminal top at full size and runs its
reset case on the netlist in the simulator, with zero delay and every flop
and memory starting unknown. The testbench checks that every control output
(``s_axis_tready``, ``m_axis_tvalid``, ``pready``, ``pslverr`` and ``irq``)
is low in reset and known in every cycle after reset release.

``make gate-fault`` shows that this check can fail. It copies the netlist to
build/pnr/gate-fault and plants a deliberate test bug in the copy. The flop
nearest ``m_axis_tvalid`` whose next state depends on its own output is
replaced by the same flop without reset. A flop without such a loop takes a
known value on the first clock edge in reset, so its missing reset could not
be seen at the ports, and it is never chosen. The target synthesizes first
when no netlist is present, and it passes only when the reset case then
fails on an unknown output. ``GATE_FAULT_PORT`` names another control
output.

The runs made for this release are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Run
     - Planted
     - Result
   * - ``make gatelevel``
     - nothing
     - passes, 7,158 checks
   * - ``make gate-fault``
     - reset of ``u_out_stage.u_fifo.count[6]`` removed, two cells from
       ``m_axis_tvalid``
     - the case fails as it must. Its first message is ``ERROR:
       tb_term_top: cycle 5: m_axis_tvalid unknown``, in the first cycle
       after the opening reset. The quiet-in-reset assertion fails in every
       cycle of reset and the outputs-known assertion in every cycle after
       it, and no frame leaves.
   * - ``make gate-fault GATE_FAULT_PORT=s_axis_tready``
     - reset of ``u_in_fmt.in_block_q`` removed, one cell from
       ``s_axis_tready``
     - the case fails on ``s_axis_tready`` high after the reset in
       mid-block (cycle 667), but the output is known from reset on, so
       the target reports a miss

The second planted flop loads a known value during the opening reset
because its input does not depend on it while ``s_axis_tvalid`` is low.
Only the reset in mid-block exposes it, through the ready check of the
case.
