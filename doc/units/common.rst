Common cells
============

Asynchronous FIFO
-----------------

``cpd_async_fifo`` carries words from a write clock to a read clock. The write and read pointers cross in
Gray code through two synchronizer flops and one more flop on the far side, and the first word falls
through to ``rdata_o``. A word pushed at a write clock edge is shown with ``rvalid_o`` from the third read
clock edge after the next write clock edge. ``wready_o`` is low while the FIFO is full.

.. list-table:: Ports
   :header-rows: 1

   * - Port
     - Direction
     - Clock
     - Description
   * - ``wrst_n``
     - in
     - ``wclk``
     - Write side reset, asserted asynchronously and released synchronously
   * - ``wvalid_i``, ``wdata_i``, ``wready_o``
     - in, in, out
     - ``wclk``
     - Push when ``wvalid_i`` and ``wready_o`` are both high
   * - ``wflush_o``
     - out
     - ``wclk``
     - Read side reset as a level on the write clock, which holds ``wready_o`` low
   * - ``rrst_n``
     - in
     - ``rclk``
     - Read side reset, asserted asynchronously and released synchronously
   * - ``rvalid_o``, ``rdata_o``, ``rready_i``
     - out, out, in
     - ``rclk``
     - Pop when ``rvalid_o`` and ``rready_i`` are both high
   * - ``rflush_o``
     - out
     - ``rclk``
     - Write side reset as a level on the read clock, which holds ``rvalid_o`` low

Each side takes only its own reset. The other side's reset reaches it through ``cpd_rst_level``, which sets
a catch flop asynchronously, passes it through two synchronizer flops and holds the level for ``HOLD``
cycles after the synchronized reset falls. The level is also high while the side's own reset is asserted.
A reset of either side empties the FIFO. While ``rflush_o`` is high, the read pointer is set to the
synchronized write pointer at every read clock edge, so the write side needs no clock while the read side
is reset. ``wflush_o`` is held for ``WFLUSH_HOLD`` (10) write cycles and ``rflush_o`` for ``RFLUSH_HOLD``
(2) read cycles.

Words are popped in the order they were pushed, and each word is popped at most once. A word is popped
unless a reset discards it, as follows.

* A write side reset lets the read side pop at its first three clock edges after the reset asserts. Every
  word not popped by then is discarded.
* A read side reset discards every word not yet popped, except a word pushed at the last write clock edge
  before the reset asserts, which can be delivered or discarded.
* A word pushed at the first three write clock edges after the read side's reset releases, or while it is
  asserted, can be delivered or discarded.
* A word pushed after that is delivered, and so is every word pushed while neither side is reset.

The holds assume that neither clock has more than two edges between two edges of the other, which is a
ratio of 2:1. The read side ends its flush ``RFLUSH_HOLD`` + 3 read cycles after the write reset releases,
and ``WFLUSH_HOLD`` must cover that time at the slower read clock. The module checks
``WFLUSH_HOLD`` >= 2 x (``RFLUSH_HOLD`` + 3) at elaboration. The receive and transmit clocks are
plesiochronous at the same nominal rate, so the bound holds with a wide margin. The ``async_fifo`` formal
harness assumes exactly this bound.
