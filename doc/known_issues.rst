Known issues
============

Tests that fail for a known reason. ``make test`` (``dv/check_results.py``)
counts a failure listed here as skipped (printed ``XFAIL``) instead of
failed, and prints ``XPASS`` when a listed test passes, as a hint to remove
its row.

Row format: one row of the table below per known failure. The first column
is the test id, exactly as the results checker prints it, either

* a row id of ``dv/units/tests.list`` or ``dv/top/tests.list``
  (for example ``common.fifo_ram``): every testcase of that run, or
* ``<id>::<testcase>`` (for example ``common.fifo_ram::test_latency``): one
  cocotb testcase, or ``<id>::simulator`` / ``<id>::timeout`` /
  ``<id>::results`` for the runner's own checks.

The other columns are free text: the owner and the reason, with an issue
reference where there is one. Keep the table valid reStructuredText: every
row starts with ``   * -`` and has as many items as the header.

.. list-table:: Known failures
   :header-rows: 1

   * - Test id
     - Owner
     - Reason
