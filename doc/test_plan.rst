Test plan
=========

Every feature and rule of the interface specification that verification must see happen has a
cover point here. The points are SystemVerilog ``cover property`` statements in the assertions
section of the module that observes them, so they count in that module's unit test and at the top
level alike. A point whose event is seen only across ports sits at the end of ``rpf_top``.
``make coverage`` reports each point as hit or not, with the runs that hit it, in
``build/cov/points.tsv``. It fails on a point that no run hit unless the point is listed with its
reason in ``dv/cov/cover_waivers.tsv``.

Line and branch coverage
------------------------

Verilator counts the lines and branches of the files in ``rtl/rpf.f`` over every unit and
top-level run of ``make test``, and ``make coverage`` merges the counts. Testbenches and the
macro's simulation model are not counted. The limit is 90% of the lines and 90% of the branches.
A line that no run can reach is listed in ``dv/cov/exclusions.tsv`` with what makes it so: code
that only the assertions or the cover points read and that synthesis leaves out, functions that
run only at elaboration for a parameter, and functions that no module calls.

Formal proofs
-------------

Some rules are proved for every input rather than covered, by ``make formal`` (the README lists
each property set with its sizes and proof). The rules below come from the interface
specification and the fence and snoop sections of the design.

.. list-table::
   :header-rows: 1
   :widths: 50 20 30

   * - Rule
     - Property set
     - Proof
   * - A snoop is answered from the directory only when no slice can hold the granule, and the
       slice gets the snoop the fabric sent otherwise (Snoop answers)
     - ``dir_decide``
     - exhaustive over the decision's inputs
   * - A granule's directory state drops only at a snoop outcome, a recall, a writeback or a
       clean eviction (Snoop answers, Allocation and victims)
     - ``dir_decide``
     - exhaustive over the decision's inputs, completions excepted
   * - A release completes only when its stream's earlier epochs have no write outstanding, and
       fences of a stream complete in order (Fences)
     - ``fence``
     - k-induction at reduced counter width
   * - A granule's chain has one head, and every request leaves its chain exactly once, slice
       requests of one granule in admission order (Ordering where operations meet, Tracker
       chains)
     - ``trk_chains``
     - k-induction with four entries
   * - An operation waiting at a directory slice's arbiter is served within ``STARVE_LIMIT`` plus
       13 cycles when at most eight snoops arrive once it starves, which withholding the RXSNP
       credits ensures (Withholding RXSNP credits)
     - ``dir_arb``
     - k-induction for every limit from 0 to 255

Cover points
------------

The tests named are those that hit a point in the coverage run behind the figures of the
README. The rows of the top-level float tests at the end of the table name no cover point yet,
and their tests are those that check the feature. Unit tests go by their make target and top-level tests by their name, and where many
top-level runs hit a point only the first four in alphabetical order are named. The far-mode
row is the exception: its tests come from single runs on seed 1 of a coverage build of this
release's RTL (``make test-atm-unit`` and five top-level atomic tests), not from the full
run.

.. list-table::
   :header-rows: 1
   :widths: 34 36 30

   * - Feature or rule (specification section)
     - Tests
     - Cover points (module)
   * - Snoop answered from the directory when no slice can hold the granule (Snoop answers)
     - ``test-dir-slice``, ``access_first_cycle``, ``atomic_acquire_retry_snoop``, ``atomic_acquire_snoop``, ``atomic_far_dirty`` and 38 more top-level runs
     - ``c_snoop_answer_dir`` (directory slice)
   * - Snoop forwarded to the owning slice (Snoop answers)
     - ``test-dir-slice``, ``atomic_random_cpu``, ``atomic_random_retry_snoop``, ``atomic_upgrade_lost``, ``cleanunique_compfailed`` and 38 more top-level runs
     - ``c_snoop_forward`` (directory slice)
   * - Snoop forwarded in a region under uncorrectable-error recovery (Snoop answers)
     - ``test-dir-slice``, ``ras_ue_dirty``
     - ``c_snoop_forward_ue`` (directory slice)
   * - Snoop waiting for an issued recall message's outcome (Snoop, recall and atomic line)
     - ``test-dir-slice``, ``atomic_acquire_retry_snoop``, ``atomic_acquire_snoop``, ``atomic_after_read_unique``, ``atomic_far_dirty`` and 15 more top-level runs
     - ``c_snoop_waits_for_recall`` (directory slice)
   * - Snoop taking the data of a checked writeback before DBIDResp (Snoop and slice requests)
     - ``test-dir-slice``, ``atomic_random_cpu``, ``atomic_random_retry_snoop``, ``fence_random_basic``, ``fence_random_recall`` and 18 more top-level runs
     - ``c_snoop_takes_writeback``, ``c_snoop_supersedes_writeback`` (directory slice). The second is no longer hit and is waived with its reason
   * - Snoop taking data claimed by a recall (Snoop, recall and atomic line)
     - ``test-dir-slice``, ``atomic_far_mode``, ``atomic_random_cpu``, ``atomic_random_retry_snoop``, ``fence_random_recall`` and 1 more top-level runs
     - ``c_snoop_takes_recall_claim`` (directory slice)
   * - Snoop taking a held atomic line (Snoop, recall and atomic line)
     - ``atomic_acquire_retry_snoop``, ``atomic_acquire_snoop``, ``atomic_after_read_unique``, ``atomic_far_dirty`` and 13 more top-level runs
     - ``c_snoop_takes_atomic_line`` (directory slice)
   * - Each request kind through the check (Request flow)
     - ``test-req-tracker``, ``access_first_cycle``, ``atomic_acquire_retry_snoop``, ``atomic_acquire_snoop``, ``atomic_after_read_unique`` and 101 more top-level runs
     - ``c_check_read_shared``, ``c_check_read_unique``, ``c_check_clean_unique``, ``c_check_writeback``, ``c_check_evict``, ``c_check_atomic_acq`` (tracker entry)
   * - Check at admission and at the head of a chain (Tracker chains)
     - ``test-req-tracker``, ``access_first_cycle``, ``atomic_acquire_retry_snoop``, ``atomic_acquire_snoop``, ``atomic_after_read_unique`` and 101 more top-level runs
     - ``c_check_at_admission``, ``c_check_at_chain_head``, ``c_check_wait`` (tracker entry)
   * - CleanUnique sent as ReadUnique: at its check, marked lost by a snoop or recall after it, and after CompFailed (Snoop and slice requests, Recall and upgrade)
     - ``test-dir-slice``, ``test-req-tracker``, ``atomic_random_cpu``, ``atomic_random_retry_snoop``, ``atomic_upgrade_lost``, ``cleanunique_compfailed`` and 23 more top-level runs
     - ``c_upgrade_converted_at_check``, ``c_snoop_marks_upgrade_lost``, ``c_upgrade_lost_after_check``, ``c_upgrade_comp_failed`` (tracker entry, directory slice)
   * - Recall meeting an upgrade at the home (Recall and upgrade)
     - ``test-dir-slice``, ``random_inject``, ``random_recall``, ``ras_ue_upgrade_at_home``
     - ``c_recall_meets_upgrade`` (directory slice)
   * - Snoop outcome S lowering a recall entry's granule to S, and a writeback of the granule checked after it (Recalls)
     - ``test-dir-slice``, ``test-recall-engine``, ``atomic_random_cpu``, ``atomic_random_retry_snoop``, ``random_all``, ``random_reset_all``, ``ras_ue_dirty``, ``recall_snoop_shared_writeback``
     - ``c_snoop_shares_recall`` (directory slice). The recall engine testbench checks that the lowered granule's message takes no line
   * - Snoop meeting a victim recall whose message waits for an upgrade at the home, SnpUnique and SnpShared, and with the upgrade held under Retry (Snoop, recall and atomic line, Recall and upgrade)
     - ``snoop_victim_recall_upgrade``, ``snoop_victim_recall_upgrade_shared``, ``snoop_victim_recall_upgrade_retry``
     - None yet. Each round of the tests checks at the ports that the snoop met the recall and fails otherwise
   * - 21 or more snoops waiting at one directory slice for an uncorrectable-error recall's outcomes (Snoop answer bound, Recalls and error events)
     - ``snoop_retry_storm_recall``
     - None yet. The test counts the waiting snoops at the ports and fails below 21
   * - Recall meeting a slice writeback, recall claiming dirty data (Recall, fills, writebacks and Evicts)
     - ``test-dir-slice``, ``atomic_after_read_unique``, ``atomic_far_mode``, ``atomic_line_then_read``, ``atomic_line_then_read_unique`` and 28 more top-level runs
     - ``c_recall_meets_writeback``, ``c_recall_claims_data``, ``c_recall_start`` (directory slice)
   * - Writeback claimed at its check, writeback whose data is gone, claimed writeback of a recall or the atomic unit sent (Request flow, Tracker chains)
     - ``test-req-tracker``, ``atomic_after_read_unique``, ``atomic_line_then_read``, ``atomic_line_then_read_unique``, ``atomic_near_add`` and 56 more top-level runs
     - ``c_writeback_claimed``, ``c_writeback_data_gone``, ``c_writeback_taken_by_snoop``, ``c_claimed_writeback_sent`` (tracker entry)
   * - Slice request for a granule held by the atomic unit (Atomics and slice requests)
     - ``atomic_line_then_read``, ``atomic_line_then_read_unique``, ``atomic_random_cpu``, ``atomic_random_retry_snoop`` and 4 more top-level runs
     - ``c_request_takes_atomic_line`` (directory slice)
   * - Completion update replayed for want of a recall slot (Allocation and victims)
     - ``test-dir-slice``, ``atomic_random_cpu``, ``atomic_random_retry_snoop``, ``fence_random_recall``, ``random_inject`` and 5 more top-level runs
     - ``c_update_replayed`` (directory slice)
   * - RetryAck, reissue on a credit grant, banked grant and its use (Retry and credit grants)
     - ``test-fabric-port``, ``test-req-tracker``, ``atomic_acquire_retry_snoop``, ``atomic_random_retry_snoop``, ``atomic_retry_snoop``, ``cleanunique_lost_while_held`` and 7 more top-level runs
     - ``c_retry_ack``, ``c_reissue``, ``c_grant_reissues``, ``c_grant_banked``, ``c_banked_grant_spent`` (tracker entry, retry bank)
   * - Tracker timeout (Timeouts)
     - ``test-req-tracker``, ``fence_write_timeout``, ``ras_tracker_timeout``, ``tracker_timeout_shared``, ``tracker_timeout_unique`` and 1 more top-level runs
     - ``c_timeout`` (tracker entry)
   * - Each atomic operation in both sizes (Atomics)
     - ``test-atm-unit``, ``atomic_acquire_retry_snoop``, ``atomic_acquire_snoop``, ``atomic_after_read_unique``, ``atomic_far_dirty`` and 16 more top-level runs
     - ``c_add_32``, ``c_add_64``, ``c_smin_32``, ``c_smin_64``, ``c_smax_32``, ``c_smax_64``, ``c_umin_32``, ``c_umin_64``, ``c_umax_32``, ``c_umax_64``, ``c_and_32``, ``c_and_64``, ``c_or_32``, ``c_or_64``, ``c_xor_32``, ``c_xor_64``, ``c_swap_32``, ``c_swap_64``, ``c_cas_32``, ``c_cas_64`` (atomic unit)
   * - Far mode: far atomics sent, the next head offered or the line freed after a far issue, and the loss count cleared when a queue drains in near mode (Atomics)
     - ``test-atm-unit``, ``atomic_far_dirty``, ``atomic_far_mode``, ``atomic_far_retry_storm``, ``atomic_random_cpu`` and more top-level runs. ``c_loss_clear_draining`` is hit by ``test-atm-unit`` seed 1 alone
     - ``c_far_atomic`` (top), ``c_far_next_again``, ``c_far_next_free``, ``c_loss_clear_draining`` (atomic unit)
   * - Each fence kind and scope (Fences)
     - ``fence_all_streams``, ``fence_epoch_window``, ``fence_later_write``, ``fence_no_writes`` and 16 more top-level runs
     - ``c_fence_acquire_device``, ``c_fence_acquire_system``, ``c_fence_release_device``, ``c_fence_release_system`` (top)
   * - Release completing while a later write of its stream is outstanding, and the write limit per stream and epoch (Fences)
     - ``test-fence-engine``, ``fence_later_write``, ``fence_random_basic``, ``fence_random_recall``, ``fence_random_reset`` and 3 more top-level runs
     - ``c_release_before_later_write``, ``c_write_block`` (fence engine)
   * - Each error type (Errors)
     - ``atomic_ops_edges``, ``atomic_ops_exact``, ``atomic_random_cpu``, ``atomic_random_retry_snoop`` and 28 more top-level runs
     - ``c_error_1_hdr_parity``, ``c_error_2_tag_fatal``, ``c_error_3_dir_ue``, ``c_error_4_trk_timeout``, ``c_error_5_snp_timeout``, ``c_error_6_recall_timeout``, ``c_error_7_unexpected_rsp``, ``c_error_8_slice_protocol``, ``c_error_9_data_parity``, ``c_error_10_poison``, ``c_error_11_dir_ce`` (top)
   * - UE queue full (Directory errors)
     - ``test-ras``
     - ``c_queue_full`` (RAS UE queue)
   * - Every line-buffer class out of lines (Forward progress)
     - ``test-line-buffer``, ``access_first_cycle``, ``apb_first_cycle``, ``fence_random_basic``, ``fence_random_reset`` and 16 more top-level runs
     - ``c_fill_class_empty``, ``c_wb_class_empty``, ``c_snoop_class_empty``, ``c_recall_class_empty`` (line buffer)
   * - Float add: two zeros of one sign and of opposite signs, cancellation of equal magnitudes to +0 (Atomics)
     - ``test-atm-fpu``
     - ``c_add32_zero_same``, ``c_add32_zero_opposite``, ``c_add32_cancel_zero`` and the same with ``add64`` (float testbench)
   * - Float add: subnormal plus subnormal, a subnormal and a normal operand, normals giving a subnormal, the smallest and the largest normal as an operand or result (Atomics)
     - ``test-atm-fpu``
     - ``c_add32_subnormal_both``, ``c_add32_subnormal_one``, ``c_add32_subnormal_result``, ``c_add32_min_normal``, ``c_add32_max_normal`` and the same with ``add64`` (float testbench)
   * - Float add: ties at the last place rounded down and up to even, a carry out of rounding into the exponent, an operand that only reaches the sticky bit (Atomics)
     - ``test-atm-fpu``
     - ``c_add32_tie_down``, ``c_add32_tie_up``, ``c_add32_round_carry``, ``c_add32_sticky`` and the same with ``add64`` (float testbench)
   * - Float add: massive cancellation with exponents equal and one apart (Atomics)
     - ``test-atm-fpu``
     - ``c_add32_massive_0``, ``c_add32_massive_1`` and the same with ``add64`` (float testbench)
   * - Float add: overflow to infinity, infinity plus infinity, infinity minus infinity, infinity and a finite number (Atomics)
     - ``test-atm-fpu``
     - ``c_add32_overflow``, ``c_add32_inf_inf``, ``c_add32_inf_minus_inf``, ``c_add32_inf_finite`` and the same with ``add64`` (float testbench)
   * - Float add: a quiet or signaling NaN as the first or second operand, and two NaNs (Atomics)
     - ``test-atm-fpu``
     - ``c_add32_qnan_a``, ``c_add32_snan_a``, ``c_add32_qnan_b``, ``c_add32_snan_b``, ``c_add32_nan_both`` and the same with ``add64`` (float testbench)
   * - Float minimum and maximum: -0 and +0, equal values, a NaN old value, a NaN operand, a signaling NaN and a number, two NaNs, opposite signs, two negative values, an infinity, a subnormal (Atomics)
     - ``test-atm-fpu``
     - ``c_fmin32_zeros``, ``c_fmin32_equal``, ``c_fmin32_nan_old``, ``c_fmin32_nan_operand``, ``c_fmin32_snan``, ``c_fmin32_nan_both``, ``c_fmin32_mixed_sign``, ``c_fmin32_both_negative``, ``c_fmin32_inf``, ``c_fmin32_subnormal`` and the same with ``fmin64``, ``fmax32`` and ``fmax64`` (float testbench)
   * - Float add, minimum and maximum in both formats, near and far, on hand-worked edge cases, at the slice ports (Atomics)
     - ``atomic_fadd32_near``, ``atomic_fadd64_near``, ``atomic_fmin32_near``, ``atomic_fmin64_near``, ``atomic_fmax32_near``, ``atomic_fmax64_near``, ``atomic_fadd32_far``, ``atomic_fadd64_far``, ``atomic_fmin32_far``, ``atomic_fmin64_far``, ``atomic_fmax32_far``, ``atomic_fmax64_far``
     - None. The reference model and each test's hand-worked values check the results
   * - Far float operation to a granule the owning slice holds shared or dirty, recalled and written back first (Atomics, Atomics and slice requests)
     - ``atomic_float_far_shared``, ``atomic_float_far_dirty``
     - None. The test checks the order of the recall, the WriteBackFull and the far atomic at the ports
   * - Binary32 and binary64 operations on the halves and the whole of one word back to back, and a float add followed at once by operations of other slices (Atomics)
     - ``atomic_float_halves``, ``atomic_float_add_then_others``
     - None. The tests predict each result or the set of possible orders
   * - Poison under float operations, near and far (Atomics)
     - ``atomic_float_poison``
     - None. The test predicts each result and its poison
   * - Float operations in flight at a reset, and float operations mixed with integer ones and compare-and-swap under Retry and snoops (Atomics, Reset)
     - ``atomic_float_reset``, ``atomic_float_retry_snoop``, ``atomic_random_cpu``, ``atomic_random_retry_snoop``, ``random_all``
     - None. The reference model replays every result at the end
   * - Reserved atomic codes 13 to 15 and a wrong-port writeback on a release's stream, which the release does not wait for (Errors, Fences)
     - ``atomic_reserved_release``, ``atomic_ops_edges``
     - None. The test requires ``SRSP_ERROR`` for each and the release's completion
   * - Atomic rate for every float operation (Performance targets)
     - ``perf_atomic_rate_fadd32``, ``perf_atomic_rate_fadd64``, ``perf_atomic_rate_fmin``, ``perf_atomic_rate_fmax``
     - None. Each prints its figure, held to 0.5 per cycle
   * - ``HWCFG.FP_ATOMICS`` and ``VERSION`` of release 1.1 (Registers)
     - ``apb_registers``
     - None. The test reads every reset value

Float operand classes
---------------------

The classes of the float rows are properties of the operands and the exact result, not states of
the design, so their cover points sit in the float testbench (``dv/atm_fpu``) rather than in the
RTL. ``make coverage`` reads them from the files in ``COV_BENCH_POINTS`` and reports them with the
others. The testbench also counts every class itself and fails when one was not hit in a format,
an operation or, for binary32 minimum and maximum, a half of the word. The ``test-atm-fpu`` entries
come from seed 1 of that test on the adder and ALU of release 1.1, not from the coverage run behind
the README.

A class is hit when a checked operation falls in it:

- A tie is an exact sum halfway between two neighbours, found from the rounding error of the
  host's sum. A carry out of rounding is a result that is a power of two while the exact sum was
  below it in magnitude.
- Massive cancellation is an effective subtraction of operands whose exponents differ by 0 or 1,
  with a result whose exponent is at least half the precision (12 bits for binary32, 26 for
  binary64) below the larger operand's.
- An operand reaches only the sticky bit when the exponents differ by more than the precision plus
  one (25 for binary32, 54 for binary64), subnormals counting at the smallest normal exponent.

The random pairs are biased toward these classes: an exponent near the other operand's, near zero
or near the largest, a negated operand nudged in its last bits, an operand ending exactly at half
the other's last place, and special values.
