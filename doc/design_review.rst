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
