.. ============================================================================
.. cal_test_plan.rst
.. Calibration engine features and cases against their tests
.. ============================================================================

===================================================
Finfoot-RX timing-skew calibration engine test plan
===================================================

1 Verification environment
==========================

The engine is verified at the top level against its own transaction-level
reference model in ``dv/cal/model/``, which is written from the calibration
engine interface specification and called over DPI. The testbench in
``dv/cal/tb/`` drives ``fr_cal_top`` with ADC words from the receiver's
channel model and with APB transfers, and compares ``skew_code``,
``pready``, ``pslverr`` and ``prdata`` with the model at every edge. Every
run starts from random initial state (``+verilator+rand+reset+2``) with
assertions on. The sign and correlate units, the update unit and the
register file have unit testbenches in ``dv/cal/unit/`` with references of
their own, and the system test in ``dv/cal/system/`` runs the engine beside
a 16-symbol receiver on one AFE. The model targets in ``dv/cal/targets/``
measure the figures of section 9 of the specification.

The make targets below run the plan.

.. list-table:: Make targets of the plan
   :header-rows: 1
   :widths: 18 82

   * - Target
     - Contents
   * - ``make cal-test``
     - The top-level tests of ``dv/cal/tb/tests.mk`` at 128 and 16 symbols in
       Verilator, two of them in the simulator, the unit testbenches at 16
       and 8 symbols, the system test and the model targets
   * - ``make cal-coverage``
     - Line and branch coverage of every ``rtl/fr_cal_*.sv`` file and the hit
       count of every cover point of section 2, from the runs of
       ``make cal-test`` (section 3)

A test is named in the tables by its ``+test`` name and runs on the seeds
that ``dv/cal/tb/tests.mk`` lists for it. Unit testbenches are named by their
folder (``unit/sign``, ``unit/regs``, ``unit/update``). The cover points are
SVA covers of ``dv/cal/cover/``, bound into ``fr_cal_update`` and
``fr_cal_regs``.

2 Control cases
===============

Every case of the control case table of the calibration engine interface
specification (section 7) has a cover point, except the interpolator code
steps, whose effect is a measured bias. The cases and their points are listed
in the following table. A point is hit at the edge at which its event takes
effect.

.. list-table:: Control cases and cover points
   :header-rows: 1
   :widths: 30 26 44

   * - Case
     - Tests
     - Cover points
   * - ``ENABLE`` set
     - ``cal_enable``, ``cal_smoke``, every test that runs blocks
     - ``c_cal_enable``, with ``ENABLE`` first seen high while the
       controller is idle
   * - ``ENABLE`` cleared in mid-block
     - ``cal_enable``, ``cal_code_write``, ``cal_meet``, ``cal_random``,
       ``unit/update``
     - ``c_cal_disable_gather``, ``c_cal_disable_decide``
   * - ``FREEZE`` set while enabled
     - ``cal_enable``, ``cal_meet``, ``cal_random``, ``unit/update``
     - ``c_cal_freeze``, a decide edge of a block that met the guard with
       ``FREEZE`` at 1
   * - ``CODE`` write while ``ENABLE`` is 0
     - ``cal_code_write``, ``cal_decide_edges``, ``cal_random``,
       ``unit/regs``
     - ``c_cal_code_write``
   * - ``CODE`` write while ``ENABLE`` is 1
     - ``cal_code_write``, ``cal_meet``, ``cal_random``, ``unit/regs``
     - ``c_cal_code_refused``
   * - A block outside the guard window, at each edge
     - ``cal_guard_edges``, ``cal_guard_noise``, ``cal_guard_stuck``,
       ``cal_guard_period``, ``cal_settings``, ``unit/update``
     - ``c_cal_skip_low`` and ``c_cal_skip_high`` (a skipped block with a
       count below ``GUARD.LOW`` and one above ``GUARD.HIGH``),
       ``c_cal_met_on_low`` and ``c_cal_met_on_high`` (a count exactly on
       each limit, which meets the guard)
   * - A code at a rail after an update
     - ``cal_saturation``, ``cal_decide_edges``, ``unit/update``
     - ``c_cal_rail_low``, ``c_cal_rail_high``, a saturated code at -256 and
       at 255
   * - Common-mode hold limited by the step
     - ``cal_common_mode``, ``cal_decide_edges``, ``cal_code_write``,
       ``unit/update``
     - ``c_cal_hold_limit_up``, ``c_cal_hold_limit_down``, an update whose
       rounded mean lies above ``+STEP`` and below ``-STEP``
   * - Updates in both modes
     - Acquisition in every test that updates, tracking in ``cal_offsets``,
       ``cal_drift``, ``cal_saturation``, ``cal_settings`` and
       ``cal_long_block``, both in ``unit/update``
     - ``c_cal_update_acq``, ``c_cal_update_track``
   * - Settings written while enabled
     - ``cal_settings``, ``cal_meet``, ``cal_random``, ``unit/regs``
     - ``c_cal_settings_enabled``
   * - ``CTRL.DP_RESET`` in each phase
     - ``cal_dp_reset``, ``cal_random``, ``unit/update``
     - ``c_cal_dp_reset_idle``, ``c_cal_dp_reset_settle``,
       ``c_cal_dp_reset_gather``, ``c_cal_dp_reset_decide``
   * - ``rst_n`` in each phase
     - ``cal_rst_n``, ``cal_random``, ``unit/update``
     - ``c_cal_rst_n_idle``, ``c_cal_rst_n_settle``,
       ``c_cal_rst_n_gather``, ``c_cal_rst_n_decide``
   * - ``SNAPSHOT`` landing at a decide edge
     - ``cal_meet``, ``cal_snapshot``, ``cal_random``, ``unit/regs``
     - ``c_cal_snapshot_at_decide``
   * - Interpolator code steps of the receiver's loop
     - ``fr_cal_target_loop`` (outside CI), ``system/cal_system``
     - None. The bias is a measured figure of the loop simulation

A reset point pairs the fall of the reset with the phase that the controller
took at the edge before, which the reset then clears. A datapath reset point
needs the synchronized ``rst_n`` to stay high, so a fall of ``rst_n`` counts
only as an ``rst_n`` point.

3 Coverage
==========

``make cal-coverage`` merges the coverage data that the runs of
``make cal-test`` leave, as ``dv/cal/cover/README.rst`` describes. The
merged builds are the top level at 128 and at 16 symbols and the sign,
register and update unit testbenches at 16 and at 8 symbols. The target fails when an engine file
is below 90% of its lines or of its branches, when a cover point of section 2
has no hit, when a passed run of a merged build left no data, and on any line
it cannot read. Every exclusion is a line of ``dv/cal/cover/exclusions`` with
its reason.
