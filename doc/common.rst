Common parts
============

Every unit builds on a few shared parts in ``rtl/common``. They are the only
places where storage macros and synchronizers appear.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Module
     - Behaviour
   * - ``pxt_reset_sync``
     - Asserts its reset output at once when ``rst_n`` falls and releases it
       on the second rising clock edge after ``rst_n`` rises.
   * - ``pxt_skid``
     - Two-entry register slice. It passes one beat a cycle with one cycle of
       latency, and ``in_ready`` is a flop output.
   * - ``pxt_fifo``
     - First-word-fall-through FIFO. ``in_ready`` is high exactly when fewer
       than ``Depth`` beats are held, so a full FIFO takes a new beat one
       cycle after a pop. At every other level a push and a pop can meet in
       one cycle. Storage is flops up to 4,096 bits and ``pxt_ram_1r1w``
       above.
   * - ``pxt_ram_sp``
     - Single-port RAM with one cycle of read latency and full-word writes.
       Read data in the cycle after a write is undefined. Up to 4,096 bits it
       is a flop array, above that it tiles the ASAP7 ``fakeram7`` macros in
       width and depth, choosing the fewest macros.
   * - ``pxt_ram_1r1w``
     - One write and one read port with one cycle of read latency. A read of
       the address being written in the same cycle returns undefined data.
       Above 4,096 bits it tiles the ``fakeregfile`` macros.

RAM contents are never reset. The macros have no simulation models in the
PDK, so ``dv/macros`` holds the project's own models with the same pins,
which drive unknown values wherever the macro's output is undefined.
