===============================
Kokopu-RDC Design Review Record
===============================

.. sectnum::

Findings
========

The architecture was reviewed before design work by reviewers who had only the
requirements and the plan, and a second set of cases was raised later against the
same plan. Each finding below held for the plan as written. The table gives the
failing case, its severity, the change made, and the test or run that covers it.
A covering test named here exists in the test suite.

The findings are listed in the following table.

====== ======== ================================================== =================================================== =====================================
ID     Severity Failing case                                       Fix                                                 Covered by
====== ======== ================================================== =================================================== =====================================
DR-1   high     Acquisition gain and DC loaded ahead of a short    Delay line is the front end's first stage, sized to itr_acq_pos, itr_acq_neg
                delay line, so most of the preamble reaches the    the estimator's windows and computation. Every
                loops with the previous fragment's gain and DC.    estimate applies from the first preamble sample.
DR-2   high     Gearbox ahead of the equalizer adds a group wait   Loop path runs on partial groups. Gearbox moved     itr_latency_large, itr_latency_small,
                to the timing loop, giving 15 to 19 cycles.        behind the equalizer and loop detector.             itr_eq_latency_large
DR-3   high     Ratio 0.999 with a 0.5% fast disk needs more than  Legal ratios 0.5 to 0.99. Other zone entries are    itr_slip, itr_slip_small,
                one baud per lane, and the loop slips bits.        invalid and their commands illegal.                 itr_slip_long, ctrl_zone
DR-4   high     A rejected command lets the next one take its      Illegal commands are dispatched in turn and consume ctrl_illegal, tb_illegal_read_large,
                gates, shifting every later sector.                exactly their fragments. Abort and timeout added.   tb_wr_illegal_large,
                                                                                                                       tb_wr_abort_large,
                                                                                                                       tb_wr_timeout_large
DR-5   high     Layer overlap writes the APP port twice in a cycle Writes slip behind the previous layer. The          ldpc_gen_check, ldpc_dec
                and reads a column before its write lands.         generator orders edges against the real pipeline
                                                                   depth, and the decoder asserts no read of a pending
                                                                   write.
DR-6   medium   A split sector overflows a samples region sized    Slots sized for two fragments with slack. Capture   sbuf_map_large, tb_split_large
                for one fragment.                                  asserts that it stays inside its slot.
DR-7   high     A servo command waits behind a full read and write Outstanding reads and writes are limited to the     ctrl_limit, tb_servo_dr7_large,
                queue for a whole 32-sector read.                  queue depth, so s_cmd never holds off within it.    tb_servo_dr7_small
DR-8   medium   SM1 lost leaves timing recovery in acquisition     Gains switch at SM1 found or at the SM1 window's    smd_large, itr_ta, itr_ta_offset,
                mode, and an asperity in an estimator window       close. Windows with flagged samples are not used.   tb_asperity_sm1_large
                corrupts the loaded phase and gain.
DR-9   high     A younger sector holds the decoder or the          Earliest-deadline decoder service with preemption,  tb_sched_younger_large,
                iterative detector while an older sector runs out  in-order iterative detector, budget with drains.    tb_sched_younger_small,
                of budget.                                                                                             tb_sched_abort_large,
                                                                                                                       tb_sched_release_large, make formal
R2-1   high     An aborted write leaves the formatter's beats in   The formatter supplies and the write path discards  wr_errors, tb_wr_abort_large,
                the stream, and the next write records them as     all 512 beats of every aborted write sector before  tb_wr_abort_small,
                good.                                              its status.                                         tb_wr_timeout_large,
                                                                                                                       tb_wr_timeout_small
R2-2   high     Preempting a pass during its extrinsic write-out   The write-out is never interrupted and the pass     tb_sched_preempt_wo_large,
                leaves extrinsics where the restart expects        counts as complete after it.                        tb_sched_preempt_wo_small, make
                channel LLRs.                                                                                          formal
R2-3   medium   The PES budget leaves out the front-end delay      The servo demodulator takes reader 0's samples      tb_servo_latency_large,
                line, and the small build exceeds 48 cycles.       ahead of the delay line through its own             tb_servo_latency_small
                                                                   corrections.
R2-4   medium   The small build's timing loop takes 15 cycles at   Precursor plus look-ahead limited to 8 bauds        itr_latency_small
                ratio 0.5, because 4 lanes carry only 2 bauds a    (cursor at tap 3, decision delay 5), latency table
                cycle.                                             per build.
====== ======== ================================================== =================================================== =====================================

Timing-recovery redesign
========================

The acquisition and tracking redesign of the timing-recovery chapter was reviewed
before its RTL was written by one reviewer who had only the requirements and that
chapter. The reviewer's findings are listed in the following table, with the change
made or the reason for none.

====== ======== ================================================== =================================================== =====================================
ID     Severity Failing case                                       Fix                                                 Covered by
====== ======== ================================================== =================================================== =====================================
TR-1   high     A warm start loads the position measured with the  The warm blend applies when the phase window's      itr_eq_warm, itr_eq_warm_small
                preamble estimate, then runs at the warm           centre reaches the delayed stream, so the position
                frequency, leaving 0.12 baud of phase error at     load runs with the step it was computed with.
                ratio 0.9375.
TR-2   high     The next fragment's start on the raw tap disarms   Loops armed to the fragment's last decision. NCO    itr_eq_warm, tb_b2b4_large,
                the loops for the last 190 bauds of a back-to-back terms and gain and baseline errors of the old tail  tb_b2b4_small
                fragment.                                          are held off once the next fragment is loaded.
TR-3   high     The small build's loop takes 15 cycles at ratio    The one-reader FIR sums its products in the cycle   itr_eq_latency_single_small,
                0.5 with a -0.5% offset when a block holds a       that forms them, which takes one cycle out of the   itr_eq_latency_diff_neg_small,
                single baud.                                       small build's path. Measured at up to 14 cycles.    itr_eq_latency_diff_pos_small
TR-4   medium   The outlier rule drops a clean middle window when  Only the two end windows are candidates, each       model_acq, itr_eq_ta_leads
                an end window is bad.                              ranked by its departure from the line fitted
                                                                   without it.
TR-5   medium   With a gate lead over 8 bits the MM detector takes Tried and reverted: no measurable gain, and the     model_timing
                2T preamble bauds from index 136.                  model's timing test got worse. Kept at index 136.
TR-6   medium   Skew offsets of the first block use the previous   Outside a fragment the step follows the loaded      itr_model_large
                fragment's step.                                   step.
TR-7   medium   The NCO update chains two 27-bit adds, a select    No change. The stage closes with 201 ps of slack in synth-loops
                and a clamp, with little margin at 3.0 ns.         synthesis.
TR-8   medium   Reader 0 flagged over the whole preamble with      Reader 1 leads when reader 0's guaranteed windows   itr_ta_reader0, itr_eq_ta_reader0
                reader 1 clean gives no phase, frequency, gain or  are all flagged and one of its own is clean. Every  (known issue at +0.5%), model_acq
                DC load.                                           load is made. The rms at +0.5% is listed as a
                                                                   known issue.
TR-9   medium   The tracking gains were not given, so stability at Gain table added from slip runs at low SNR.         itr_slip_model, slip
                low SNR could not be checked.
TR-10  low      The DC load is biased by up to 4.65% of the        Not changed. The DC loop removes the residue in     not covered
                preamble amplitude at ratio 0.9375.                tracking. Listed as a known issue.
TR-11  low      The outlier threshold is above the third-harmonic  Text corrected, and the residual bias near ratio    itr_acq_pos_small (known issue)
                ripple, so the rule never acts on it.              one is stated.
TR-12  low      The legal ratio range is not stated, and the step  Range 0.5 to 0.99 stated with the margin to the     itr_acq_pos, ctrl_zone
                floor limits tracking above ratio 0.991.           floor.
TR-13  low      The bit-centre distance from the zero crossings is Text corrected.                                     text only
                misstated.
====== ======== ================================================== =================================================== =====================================

Later findings
==============

The following findings were raised against the block as built, by the top-level
tests and their verification, and are listed with the change made.

====== ======== ================================================== =================================================== =====================================
ID     Severity Failing case                                       Fix                                                 Covered by
====== ======== ================================================== =================================================== =====================================
R3-1   medium   With the sector time rounded down to 128 cycles    Sector time in whole cycles from the zone step. The tb_sched_release_large,
                and counted from the last packed group, a sector   deadline allows for the read path's lag, and the    tb_sched_release_small,
                held to its deadline could be released after three release tests measure that lag.                     sbuf_sched_large
                sector times of its last sample.
R3-2   low      The servo mark is taken at the first local maximum The mark is the largest correlation from the first  servo_lowsnr_large,
                above the threshold, which a ripple on the rising  crossing to 7 samples after it.                     servo_lowsnr_small
                correlation places early at low SNR.
R3-3   low      The interface did not say, in port terms, when a   Status order section states the two-word status     tb_overrun_large,
                held release frees a buffer slot, so an overrun    queue and the slot rule.                            tb_overrun_stat_large,
                could not be predicted from the ports.                                                                 tb_overrun_small,
                                                                                                                       tb_overrun_stat_small
R4-1   medium   The lowest legal step, 4,236,686, lies above       Lowest legal step 2^22 / 0.99 rounded up,           tb_servo_zone_large,
                2^22 / 0.99, so a zone written at ratio 0.99 is    4,236,671, in the RTL, the register header, the     tb_servo_zone_small, ctrl_zone
                not valid and every read of it is illegal.         model and the interface.
R4-2   medium   A power-up reset whose synchronizer starts low     pready is the ready register gated by the           pready_powerup_large,
                gives no reset edge, so pready stays high until    synchronized reset.                                 pready_powerup_small
                the first pclk edge.
R4-3   medium   LLR shift 6 saturates the 6-bit LLRs and priors    LLR shift 7 in the trained and reset tables.        loss, sdet_model_l8
                near a sector failure rate of 1e-2, so the bit-    The loss at the zone budget falls from 0.20 to
                true detector fails three to four times as many    0.11 dB and at budget 1 from 0.52 to 0.19 dB.
                sectors as the floating-point one at budget 1.
R4-4   low      The slip run wrote ratio 0.99 as a step the zone   The run stops on an illegal sector, and a one-bit   itr_slip_model, slip
                rule refused, and read every sector illegal, so it shift self-check shows that a slip is reported.
                reported every sector slipped.
====== ======== ================================================== =================================================== =====================================

Review of the lead-reader change
================================

The lead-reader rule, the in-range rewrite of the estimator's table reads and the
lowest legal step of 4,236,671 were reviewed after they were written, by a reviewer
who had only the requirements and the timing-recovery chapter with its changes. The
review was worked by hand from the chapter's rules, and nothing was simulated. Its
findings are listed in the following table. The fixes of TR-14 to TR-17 and TR-21
were made later, with the estimator changes of the next section.

====== ======== ================================================== =================================================== =====================================
ID     Severity Failing case                                       Fix                                                 Covered by
====== ======== ================================================== =================================================== =====================================
TR-14  medium   Reader 0 with only window 6 of its guaranteed      Reader 1 leads when it has more clean guaranteed    itr_find_tr14, model_acq
                windows clean still leads with a one-window set,   windows than reader 0.
                so no frequency is loaded although reader 1 is
                clean.
TR-15  low      Both readers flagged over windows 4 to 6 with      On a tie of one clean guaranteed window or none,    itr_find_tr15 (known issue)
                reader 1 clean at windows 9 and 10 gives no load,  the lead goes to the reader whose set by the
                although reader 1 could give a pair load.          magnitude rule would hold more windows, and the
                                                                   pair load is made. The rms after the load is a
                                                                   known issue.
TR-16  medium   Reader 1's guaranteed windows are placed for       Reader 1's windows move by the skew rounded to      itr_find_tr16, model_acq
                reader 0. At a skew of +4 bauds and a gate lead of whole samples. A window that would start before the
                64 bits, its window 4 holds bits from before the   fragment is flagged.
                preamble, which bias its gain and DC loads.
TR-17  medium   With reader 1 leading, reader 0 gets no gain or DC Each reader's gain and DC come from its own clean   itr_find_tr17, model_acq
                load and keeps another zone's or the reset values  guaranteed windows, from window 5 when 4 and 6 are
                while it feeds the two-dimensional sum.            both flagged.
TR-18  low      The chapter writes the lead reader as reader 0,    The chapter names the lead and the other reader by  text only
                which conflicts with the physical numbering of     subscript.
                SKEW and the ports.
TR-19  medium   The latency table assumes zero offset. At ratio    No RTL change. The path through a single-baud block itr_eq_latency_single_small,
                0.5 and -0.5% the small build reaches 16 cycles    stays within 14 cycles (13 with the one-stage FIR   itr_eq_latency_single_pos_small,
                and the large build 13.                            of TR-3), because a late first use and a slow       itr_eq_latency_single_large,
                                                                   arrival never meet. The cycles beyond the path      itr_eq_latency_single_pos_large
                                                                   come from zero weights of the MM detector on
                                                                   random data, which the chapter now states.
TR-20  low      The conversion of a ratio to a step is not stated, The interface now states that a step is rounded to  ctrl_zone
                and a truncated step at ratio 0.99 is not valid.   nearest or up.
TR-21  low      The reciprocal's 0.78% error on the fitted angle   One Newton step on the reciprocal of S0, which      itr_find_tr21, itr_find_tr21_small
                can add up to 0.6% of a bit to the start phase at  leaves 0.008%.
                ratio 0.99 and +-0.5%.
TR-22  low      The 4.55% rms with reader 1 leading at +0.5% is    Listed as a known issue. The loop takes no baud     itr_ta_reader0 (known issue)
                not listed, and the loop coasts while either       while either reader is flagged.
                reader is flagged.
====== ======== ================================================== =================================================== =====================================

Review of the estimator fixes
=============================

The fixes of TR-14 to TR-17 and TR-21, the lead rule on a tie and the single-baud
latency analysis were reviewed in the timing-recovery chapter before their RTL was
written, by one reviewer who had only the requirements and that chapter. The
reviewer transcribed the chapter's formulas into a script and ran it on noise-free
preambles. The findings are listed in the following table.

====== ======== ================================================== =================================================== =====================================
ID     Severity Failing case                                       Fix                                                 Covered by
====== ======== ================================================== =================================================== =====================================
R5-1   high     Near the odd multiples of 1/32 of the ratio        The basis index has 8 bits, which removes the tie   model_acq, model_acq_image (known
                (0.53125, 0.59375, 0.96875), the preamble's image  bias. The image is not removed: a correction        issue)
                leaks into each window's bin by up to 0.042 and    through double-angle basis sums was built and taken
                every other basis index lies on a rounding tie.    out, because it moved the ratio-0.99 unit cases the
                All windows see the same error, so the grid starts wrong way. Listed as a known issue.
                up to 4% of a bit off on a clean preamble.
R5-2   low      The DC load carries up to 7% of the preamble       Not fixed. The chapter states the residue, which    not covered
                amplitude at ratio 0.55, because a window holds a  the baseline loop removes (as TR-10).
                fractional number of preamble periods.
R5-3   medium   At ratio 0.5, +0.5% and a gate lead of 0, window 7 The phase window is the highest guaranteed window   The rule: itr_model_large,
                runs past the preamble end, passes every test and  left in the set, or the set's highest window when   itr_model_small and the acquisition
                becomes the phase window, which moves the grid by  it holds none.                                      tests' load check. The case itself:
                up to 4.9% of a bit.                                                                                   not covered
R5-4   medium   A short last fragment's estimate is still in       The estimator holds step and ratio from the raw     tb_zone_short_step_large,
                computation when the control unit changes the step tap's sof until its loads are made.                 tb_zone_short_step_small
                after the gate falls, so its loads use the next
                zone's step and ratio.
R5-5   medium   Writing the recommended LOOP_GAIN word 0x00061544  The chapter states that firmware sets the timing    text only
                clears the gain loop's shifts in bits 27:20.       fields of LOOP_GAIN by read-modify-write, which
                                                                   keeps the gain loop's shifts.
R5-6   low      Readers tied at one clean guaranteed window each,  The tie rule of TR-15 compares the sets that the    itr_find_tr15, model_acq
                with reader 0's set holding that window alone,     readers would form.
                give no frequency load although reader 1's set
                would hold five windows.
R5-7   low      At ratio 0.99 and +0.5% the folded third harmonic  The chapter states the phase bias (up to 2.7% of a  itr_acq_pos_small (known issue)
                moves every window's angle alike, and the phase    bit), which the loop removes in tracking.
                load by up to 3% of a bit, which no budget
                covered.
====== ======== ================================================== =================================================== =====================================

Review of the repeatable-runout fields
======================================

The repeatable-runout fields, a change of the architecture after release 1.0,
were reviewed in the same way before their design work, and each finding held
for the plan as written. The findings are listed in the following table.

====== ======== ================================================== =================================================== =====================================
ID     Severity Failing case                                       Fix                                                 Covered by
====== ======== ================================================== =================================================== =====================================
RR-1   high     With the fields on and ``m_servo_tready`` held     A four-word output queue. Each command reserves one servo_rro_spacing_large,
                low, wedge N's two words fill a two-word queue,    or two words by its latched enable, and the         servo_rro_spacing_small,
                the consumer takes one, the next command is taken  demodulator takes a command only while no wedge's   tb_servo_rro_bp_large,
                and its RRO word finds the queue full. A word is   samples are being taken and at most one earlier     tb_servo_rro_bp_small
                lost and the framing slips for every later wedge.  wedge holds or has reserved words.
RR-2   high     With the fields on, a defect over the servo mark   With the servo mark missing the RRO word follows    tb_servo_rro_odd_large,
                leaves the bursts and the RRO window without a     the mark-missing PES word at once, and a gate that  tb_servo_rro_odd_small,
                position, so no RRO word and no ``tlast`` come,    falls inside the RRO field sends the RRO word after servo_rro_large, servo_rro_small
                no further servo command is taken and the servo    its fall. Both carry zero values and the RRO
                queue fills until ``s_cmd`` holds off the reads.   mark-missing flag, and the error table gives both
                A gate falling inside the RRO field does the same. cases.
RR-3   medium   Firmware clears SV_RRO.ENABLE after wedge N's PES  The enable and every RRO field are latched when the tb_servo_rro_regs_large,
                word has left without ``tlast`` and before its     command is taken, and every word carries its type   tb_servo_rro_regs_small,
                RRO window, so no RRO word follows and wedge N+1's in bit 7.                                           servo_rro_regs_large,
                PES word is read as wedge N's RRO word. Setting it                                                     servo_rro_regs_small
                instead sends a lone RRO word with ``tlast``.
RR-4   low      ``rst_n`` falls after wedge N's PES word has       The interface states that a reset can end a wedge   tb_servo_rro_rst_pes_large,
                left without ``tlast``, so its RRO word never      after its PES word without ``tlast`` and that the   tb_servo_rro_rst_mid_large,
                comes, and a consumer that is not reset reads the  first word after a reset is a PES word, which the   tb_servo_rro_rst_end_large and their
                next PES word as wedge N's RRO word.               type bit shows.                                     small builds, servo_rro_reset_large,
                                                                                                                       servo_rro_reset_small
RR-5   low      The plan fed the servo demodulator from the front  The plan now gives the raw tap, and the RRO field   tb_servo_rro_latency_large,
                end's delayed and corrected stream, where the      uses the same tap and wedge sample index.           tb_servo_rro_latency_small (PES
                block takes reader 0's raw samples ahead of the                                                        latency with the fields on, SV_RWIN
                delay line. On that stream the delay line adds                                                         at the same value in both builds)
                about 17 cycles to the PES path, and an RRO window
                counted there would be offset by the delay line
                and differ per build.
====== ======== ================================================== =================================================== =====================================

Review of the small build's one-cycle FIR
=========================================

In the small build the equalizer's FIR forms its 12 products and their sum in one
cycle, which takes one cycle out of the timing loop's path. The change was
reviewed by one reviewer who had only the requirements and the changed chapter
text, after its design. The alignment of the LMS inputs, the span of discarded
gradients after a command load, the target snapshot, the fragment markers and the
latency tables were checked and found to hold. The findings are listed in the
following table.

====== ======== ================================================== =================================================== =====================================
ID     Severity Failing case                                       Fix                                                 Covered by
====== ======== ================================================== =================================================== =====================================
FR-1   medium   Small build, ratio 0.5 at -0.5%, a stepped sample  The timing-recovery chapter gives the path (13      itr_eq_latency_diff_neg_small,
                whose baud is last in its block ahead of a         cycles) and states that zero-weight cycles are set  itr_eq_latency_diff_pos_small for the
                single-baud block, inside a run of 12 equal bits.  by the data, and the case is listed as a known      path, itr_eq_latency_run_small for
                Every changed baud meets zero Mueller-Muller       issue. The chapter no longer says that the          the run (up to 16 cycles, known
                weights for two cycles, so the phase first moves   data-dependent cycles stay within the limit.        issue)
                15 cycles after the sample.
FR-2   low      A command's last fragment is a split tail of fewer No change. The case predates the one-cycle FIR and  None. Listed as a known issue.
                than about 2,070 bauds and the next command        affects only the SNR margin of such a fragment.
                follows at once. Decision cycles t+1 to t+F+2
                after the load still carry the old command's
                bauds, and their error, taken with the new
                command's target, enters the old fragment's error
                power.
====== ======== ================================================== =================================================== =====================================

Review of soft averaging
========================

Soft averaging of retries, a change of the architecture after release 1.0, was
reviewed in the same way before its design work, and each finding held for the
plan as written. The findings are listed in the following table.

====== ======== ================================================== =================================================== =====================================
ID     Severity Failing case                                       Fix                                                 Covered by
====== ======== ================================================== =================================================== =====================================
SA-1   high     The store holds eight reads of X, the host         A write sector whose LBA the store holds empties    tb_avg_sa1_large, tb_avg_sa1_small,
                rewrites X, and an avg retry of X converges to the the store in command order, after every older keep  order_mix_s4
                old codeword, whose CRC, seeded by the LBA alone,  or avg sector of that LBA is final and swept, and
                passes, so stale data is released as good.         younger avg sectors wait for it.
SA-2   high     With the store combined, the extrinsic APP less    The extrinsic write-out of a combining pass is      tb_avg_sa2_large, tb_avg_sa2_small,
                the slot's LLR has the wrong sign where both reads clamp((APP << s) - L, -31, 31), with L re-read from ldpc_dec
                agree, and APP less the combined value drops the   the slot (dl_own). For s = 0 it is the release 1.0
                earlier reads from the priors.                     rule.
SA-3   medium   Keeping the slot's final LLRs counts earlier reads Only streaming LLRs are kept. The capture mirrors a tb_avg_sa3_large, tb_avg_sa3_small,
                twice through the priors, and after forced         keep sector's columns into a staging region, and    sbuf_avg_large
                termination or an abort the slot holds extrinsics. the sweep adds that region to the store.
SA-4   medium   A sweep that waits for the keep sector's release   A sweep starts when its sector and every older avg  tb_avg_sa4_large
                lets a stalled m_rdata hold an avg sector past its sector are final, in command order, independent of
                last pass start.                                   the release.
SA-5   low      A clear in mid-sweep leaves a count of one over    A clear is held while a sweep runs or while a       tb_avg_sa5_large, tb_avg_sa5_small,
                sums of several reads, and a clear between two     combining avg sector is not final, and              store_directed
                passes mixes combined and lone passes.             AVG_STAT.CLR_PEND shows it.
====== ======== ================================================== =================================================== =====================================

Review of the zone ratio
========================

Forming the estimator's ratio when a zone entry is written, in place of a
divider in the read path that restarted at each step change, changes the
architecture, and it was reviewed in the same way. The reviewer had the
requirements and the changed text of the timing-recovery, microarchitecture and
interface chapters. The findings are listed in the following table.

====== ======== ================================================== =================================================== =====================================
ID     Severity Failing case                                       Fix                                                 Covered by
====== ======== ================================================== =================================================== =====================================
ZR-1   high     A clk reset inside the 24 division cycles of a     The entry and its ratio are written together in one ctrl_zone_rst, tb_apb_cut_large,
                ZONE_CMD write leaves the entry unstored, and the  cycle. The bridge fails every access whose pready   tb_apb_cut_small,
                text says the access completes only when the table has not risen when rst_n falls, through a flag that tb_apb_cut_slow_large,
                has been written, so pready never rises.           the raw clk reset sets on the pclk side (Interface  tb_apb_cut_slow_small, common_cdc
                                                                   Specification, Reset of clk alone).
ZR-2   medium   A dispatch reads entry E in the cycle the divider  Step and ratio share the table's port and address   ctrl_zone_race
                stores the new E, and the outcome is not given.    and are written in one cycle. A write and a
                                                                   dispatch in one cycle are ordered dispatch first.
ZR-3   low      A clk reset clears ratios kept in reset flops      The ratio array is not reset, like the entries.     ctrl_zone_rst_read
                beside a table that survives the reset, so a read  The reset clears every valid bit, so a read of the
                of an old entry gets a ratio of another step.      entry is illegal until it is written again.
ZR-4   low      An illegal command with step 0, an unwritten entry Only a dispatch with a valid entry loads ctl_zone   ctrl_illegal, tb_illegal_read_large
                or a servo command loads a ratio unrelated to its  and ctl_ratio. An unwritten entry is never valid.
                step onto the port.                                Stated in the microarchitecture.
ZR-5   high     A read gate cut inside the preamble and the next   Each unit keeps its per-fragment state for every    tb_rgate_drop_pre_large,
                read at another step within the rules: the         fragment in flight. The estimator captures the step tb_rgate_drop_pre_small,
                estimator still holds the cut fragment's step, and and ratio at the raw sof and queues the loads until tb_cut_pre_large, tb_cut_pre_small,
                the next fragment's windows start on it.           they are used, the soft detector copies each        tb_cut_run_large, tb_cut_run_small,
                                                                   fragment's table and target into its windows, and   itr_cut_same_large, itr_cut_run_small,
                                                                   the equalizer and sector-buffer queues hold every   sdet_short_l8, sdet_short_l4,
                                                                   fragment the rules allow.                           eq_burst_large, sbuf_burst_large
ZR-6   low      The 32-cycle rule for a new step keeps no stated   The rule is kept for the formatter and no longer    tb_zone_take (both rules kept)
                reason once the ratio comes with the entry.        cites the divider.
ZR-7   low      The ZONE_CMD completion time is "a few cycles",    Exact clk-side times given: 4 cycles for a read     ctrl_zone_time
                which no test can check.                           back, 28 for a write, 2 for other registers.
====== ======== ================================================== =================================================== =====================================

Review of short fragments
=========================

Keeping the state of every fragment in flight, so that a read may follow a
read gate cut in its preamble at any spacing the formatter rules allow, changes
the timing-recovery, soft-detector, equalizer and sector-buffer chapters, and
the change to the APB bridge at a reset of ``clk`` changes the interface
specification. Both were reviewed in the same way, by a reviewer who had the
requirements and the changed chapters. The findings are listed in the following
table.

====== ======== ================================================== =================================================== =====================================
ID     Severity Failing case                                       Fix                                                 Covered by
====== ======== ================================================== =================================================== =====================================
SF-1   high     Large build at ratio 0.5 with SKEW 255: a read     A nominal position that would fall past the first   tb_cut_skew_large,
                gate cut to one cycle gives a fragment of one      block is placed on the later reader's first sample, itr_cut_skew_large,
                block with nominal loads, whose first baud lies    so every fragment yields a baud. Checkers require a itr_cut_skew_model_large
                past that block, so no bd_sof comes, the loops     bd_sof before every bd_eof.
                stay held and the equalizer and sector buffer lose
                their place.
SF-2   medium   Closes of split sectors by abort or timeout hold   The fragment queue holds 128 entries in both        sbuf_close_large, sbuf_close_small,
                fragment-queue entries beside one-cycle fragments  builds, an assertion holds the closes at eight, and ctrl_timeout_edge
                five cycles apart, so the small build needs 71     the interface gives the edge at which a timeout
                entries against 64.                                takes effect.
SF-3   medium   Windows of two fragments with different tables     None needed. Each field group is replaced at the    sdet_handover_l8, sdet_handover_l4
                start 32 cycles apart on one engine, and the       stage that reads it, and R and the prior travel
                earlier window's last LLRs seem to use the later   with each step to the LLR stage. The chapter says
                set.                                               so, and the checker follows every stage.
SF-4   medium   A ZONE_CMD write or an abort completes on the clk  The interface specification says that the reset     tb_apb_cut_large, tb_apb_cut_small
                side and rst_n falls before pready, but the text   removes the effect on the registers, that a cut
                says that whatever the access did is undone.       ZONE_CMD write leaves its entry whole and not
                                                                   valid, and that effects at other ports stay.
SF-5   low      An access in the first pclk cycle after rst_n is   The interface specification says that an access     tb_rst_clk_large, tb_rst_clk_small
                released has no stated outcome, because only an    that starts within the bound may complete either
                upper bound is given.                              way.
SF-6   low      Two estimated fragments at the minimum finish      None needed. The estimate reads a second copy taken itr_flags_late_large,
                spacing: the copied window flags seem to be read   with the vectors, and the chapter describes both    itr_flags_late_small
                after the next fragment's copy replaces them.      copies.
SF-7   low      The text has window w+32 reuse the bauds-after     The chapter names w+16 and gives the margin of 28   sdet_short_l8, sdet_short_l4
                store of window w, where the store is shared by w  cycles, which the testbench measures.
                and w+16.
SF-8   low      The reset state of the load queue, its result      The chapter states that the queue, the count and    itr_reset_queue_large,
                slots and the estimator copies is not stated.      the estimator are empty after a reset, and checkers itr_reset_queue_small
                                                                   assert it.
====== ======== ================================================== =================================================== =====================================

Review of slot reclaim
======================

The slot reclaim lets the newest sector, when its read gates were cut short,
give its buffer slot to the next sector, and moves the pull-in of forced
termination to ``T - floor(T/64) - 536`` cycles. It changes the sector-buffer
chapter and the interface specification's status order. One reviewer had the
requirements and the changed chapters, and the findings are listed in the
following table. A formal harness run found SR-7 afterwards.

====== ======== ================================================== =================================================== =====================================
ID     Severity Failing case                                       Fix                                                 Covered by
====== ======== ================================================== =================================================== =====================================
SR-1   high     The deadline load at the end of a capture seemed   The chapter says that the load takes the smaller    a_left_no_rise (checker),
                to overwrite the counter that a pull-in had        value and never raises a running counter, which the sbuf_sched_small, sbuf_reclaim_small
                started, so the small build would lose whole       RTL already did, and a checker asserts it.
                sectors behind a failing one.
SR-2   high     A pass chosen in the cycle of the reclaim starts   Such a pass is orphaned and aborted, no pass is     sbuf_reclaim_large, sbuf_reclaim_small,
                on the reclaimed slot one cycle after the          chosen for the slot in the allocation cycle, and    tb_reclaim_decode_small
                allocation, outside the orphan rules.              the orphan gets no column grant.
SR-3   medium   A keep sector whose sweep has ended, or is         A keep sector in state FINAL, a sector holding a    tb_reclaim_keep_final_large,
                decided in the cycle of the reclaim, could be      write mark, and one that a write event in the same  tb_reclaim_keep_final_small,
                displaced after the store took its read.           cycle would mark are never displaced.               tb_reclaim_avg_write_large,
                                                                                                                       tb_reclaim_avg_write_small,
                                                                                                                       sbuf_reclaim_large, sbuf_reclaim_small
SR-4   medium   The age was counted from allocations, so a whole   The age is counted between first read-gate rises,   tb_reclaim_cases_large,
                sector whose descriptor waited behind a held write which the sector buffer stamps from                 tb_reclaim_cases_small,
                event could be displaced.                          ``ctl_rd_gate``, and the interface states it so.    sbuf_reclaim_large, sbuf_reclaim_small
SR-5   low      A closed split sector that is displaced lost its   The displaced sector keeps the aborted flag of a    tb_reclaim_split_both_large,
                aborted flag, and the keep rows of the interface   close, and the keep rows and the store paragraph    tb_reclaim_keep_keep_large,
                did not allow a displacing keep sector to take the state the reclaim cases.                            tb_reclaim_keep_keep_small,
                staging region.                                                                                        sbuf_reclaim_large, sbuf_reclaim_small
SR-6   low      A long run of cut sectors releases 513 cycles per  The interface says that each overrun sector         tb_reclaim_run48_large,
                overrun sector, so the three-sector bound cannot   released ahead costs 513 cycles outside the bound.  tb_reclaim_run48_small
                hold behind it in any design.
SR-7   medium   Reclaims accepted two cycles apart each pulled in  Only a pull-in that lowers the counter makes the    formal (allocations in back-to-back
                the same oldest slot and made its fit flag stale,  fit flag stale.                                     cycles), sbuf_fv_rand
                so a sector at its deadline was not forced within
                five cycles.
====== ======== ================================================== =================================================== =====================================
