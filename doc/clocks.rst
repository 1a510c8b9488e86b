Clock domains, resets and crossings
===================================

Domains
-------

.. table::

   ========  =============  =====  ==========================================
   Domain    Clock          Freq   Contents
   ========  =============  =====  ==========================================
   core      ``i_clk``      400    AXI4-Lite, registers, IRQ, schedule table
                                   RAMs, scanner, sensor conditioning, fuzzy
                                   engine, outputs, read side of C1,
                                   destination of C2, source of C3
   sample    ``i_smp_clk``  100    AXI4-Stream slave, write side of C1
   timebase  ``i_tb_clk``   50     prescaler, time of day, destination of C3,
                                   source of C2
   ========  =============  =====  ==========================================

Frequencies are in MHz. The three clocks are mutually asynchronous; no
phase or ratio relation is assumed anywhere in the design.

Resets
------

Each domain has its own active-low reset input (``i_rst_n``, ``i_smp_rst_n``,
``i_tb_rst_n``), asynchronous to everything. It enters its domain through
``feed_rst_sync``: assertion is asynchronous, deassertion is synchronized
through ``SYNC_STAGES`` flops and then held for ``RST_HOLD`` further cycles of
the domain clock by a counter inside the wrapper. Every other flop of the
domain uses a synchronous active-low reset from the wrapper's output.

.. table::

   ========  =========  ==============================================
   Domain    RST_HOLD   Internal reset length after input deasserts
   ========  =========  ==============================================
   core      64         >= 66 cycles, 165 ns
   sample    16         >= 18 cycles, 180 ns
   timebase  8          >= 10 cycles, 200 ns
   ========  =========  ==============================================

Requirements on the reset inputs: the domain clock runs while the reset is
asserted, and the input stays low for at least one full clock cycle of its
domain. Because every internal reset lasts at least 160 ns (eight timebase
cycles), the far side of every crossing always observes a reset side's
control bits at their idle value before that side starts a new transfer:
this is the property the crossing protocols below rely on.

``feed_rst_sync`` ports: ``i_clk``, ``i_rst_n`` (raw), ``o_rst_n``
(synchronized, stretched). Parameter ``RST_HOLD``.

``feed_sync_bit`` ports: ``i_clk``, ``i_rst_n`` (synchronous, from the
destination's ``feed_rst_sync``), ``i_d`` (asynchronous), ``o_q``.
Parameters ``STAGES`` (2 or 3, default ``SYNC_STAGES``) and ``RESET_VALUE``.
These two modules are the only places where synchronizer flops are written;
both mark them for the flow (``(* async_reg = "true" *)``).

Crossings
---------

Exactly three crossings exist. No other signal crosses a domain boundary.

.. table::

   ====  ================  =======================  ============================
   Name  From -> to        Primitive                Payload
   ====  ================  =======================  ============================
   C1    sample -> core    ``feed_cdc_fifo``        ``{tuser, tdata}``, 19 bits
   C2    timebase -> core  ``feed_cdc_handshake``   snapshot ``{time_set,
                                                    hour, minute, second}``,
                                                    18 bits, free-running
   C3    core -> timebase  ``feed_cdc_handshake``   command ``{op, value}``,
                                                    28 bits, on demand
   ====  ================  =======================  ============================

Four-phase handshake (C2, C3)
-----------------------------

``feed_cdc_handshake #(WIDTH)``:

.. table::

   ==================  ====  =====  ===========================================
   Port                Dir   Side   Meaning
   ==================  ====  =====  ===========================================
   ``i_src_clk``       in    src
   ``i_src_rst_n``     in    src    synchronous, from the source rst_sync
   ``i_src_valid``     in    src    source offers a payload this cycle
   ``i_src_data``      in    src    payload, ``WIDTH`` bits
   ``o_src_ready``     out   src    idle: a payload offered now is loaded
   ``i_dst_clk``       in    dst
   ``i_dst_rst_n``     in    dst    synchronous, from the destination rst_sync
   ``o_dst_valid``     out   dst    one-cycle pulse: ``o_dst_data`` is new
   ``o_dst_data``      out   dst    last captured payload (register)
   ==================  ====  =====  ===========================================

Protocol. The source holds a request flop ``req`` and a holding register
``hold``; the destination holds an acknowledge flop ``ack`` and a capture
register. Each control bit crosses through ``feed_sync_bit``.

* The source is *ready* when ``req = 0``, its synchronized ``ack = 0`` and its
  post-reset guard has expired (``SYNC_STAGES + 1`` source cycles after reset,
  so that the synchronized ``ack`` reflects the far side and not the
  synchronizer's reset value). A transfer is ``i_src_valid & o_src_ready``: in
  that cycle ``hold`` loads ``i_src_data`` and ``req`` rises.
* ``hold`` does not change while ``req = 1`` or while the synchronized ``ack``
  is 1.
* The destination captures ``hold`` into its output register when its
  synchronized ``req`` is 1 and ``ack = 0``, pulses ``o_dst_valid`` and raises
  ``ack``. It lowers ``ack`` when the synchronized ``req`` is 0.
* The source lowers ``req`` when the synchronized ``ack`` is 1, and is ready
  again once the synchronized ``ack`` has fallen.

``req`` and ``ack`` reset to 0. ``hold`` and the capture register are data: they
are not reset, so a reset of one side never changes a payload that the other
side may be sampling, and the capture register output is meaningful only after
the first ``o_dst_valid``.

::

   src_clk   _/~\_/~\_/~\_/~\_/~\_/~\_/~\_/~\_/~\_/~\_/~\_/~\_
   valid&rdy ___/~~~\___________________________________________
   hold      ===X=A=====================================X=B=====
   req       ___/~~~~~~~~~~~~~~~~~~~~~~\____________________/~~~
   ack(dst)  ___________/~~~~~~~~~~~~~~~~~~~~~~~~~\_____________
   dst_valid ___________/~\_____________________________________
   dst_data  ===========X=A=================================

Reset cases:

.. table::

   ===============================  ==========================================
   Case                             Outcome
   ===============================  ==========================================
   source reset, destination has    ``req`` falls; the destination may still
   not yet seen ``req``             capture ``A`` (stable, not reset) or never
                                    see it; either way the pair returns to
                                    idle. The next load waits for the guard.
   source reset after capture       ``req`` falls; destination lowers ``ack``;
                                    the source, out of reset, waits for the
                                    synchronized ``ack = 0`` before loading.
   destination reset before         ``ack`` stays 0; after reset the
   capture                          destination sees ``req = 1`` and captures
                                    ``A``: the pending transfer completes.
   destination reset after capture  ``ack`` falls early; the source either has
                                    already dropped ``req`` (idle) or sees the
                                    destination capture ``A`` once more after
                                    reset. A command delivered twice is
                                    idempotent (see timebase).
   both reset together              both sides idle; nothing is delivered.
   ===============================  ==========================================

Because every internal reset lasts at least eight timebase cycles, a source
that resets always holds ``req`` low long enough for the destination to see
it low before a new payload is loaded, so the destination never captures
while ``hold`` changes.

Throughput. One transfer takes two synchronizer delays in each direction. For
C2 (50 MHz source, 400 MHz destination) a round trip is below 60 timebase-side
nanoseconds plus 8 core cycles, so snapshots arrive at least every 200 ns. For
C3 the round trip is below 8 timebase cycles plus 8 core cycles (200 ns).

Sample FIFO (C1)
----------------

``feed_cdc_fifo #(WIDTH, DEPTH)``, ``DEPTH`` a power of two (16):

.. table::

   ==================  ====  =====  ===========================================
   Port                Dir   Side   Meaning
   ==================  ====  =====  ===========================================
   ``i_wr_clk``        in    write
   ``i_wr_rst_n``      in    write  synchronous, from the sample rst_sync
   ``i_wr_valid``      in    write  a beat is offered
   ``o_wr_ready``      out   write  registered; 0 while full or not resumed
   ``i_wr_data``       in    write  ``WIDTH`` bits
   ``o_wr_resumed``    out   write  registered; write side has resumed
   ``i_rd_clk``        in    read
   ``i_rd_rst_n``      in    read   synchronous, from the core rst_sync
   ``o_rd_valid``      out   read   registered output holds a beat
   ``i_rd_ready``      in    read   the consumer takes the beat
   ``o_rd_data``       out   read   registered
   ==================  ====  =====  ===========================================

Storage is ``feed_regfile_2p`` (flop array behind a 1W1R wrapper: write port
in the write domain, asynchronous-read port used by the read domain only at
addresses the gray pointers have published). Pointers are ``log2(DEPTH)+1``
bits, binary inside each domain and gray-coded on the crossing; each pointer
bit crosses through ``feed_sync_bit``. The read side registers the beat and
offers it with valid/ready, and drains one beat per core cycle.

Independent resets. Each side has a reset request flop ``rr`` (1 while its
domain is in reset, reset value 1) and a flush acknowledge flop ``fa``, each
crossed to the other side through ``feed_sync_bit``.

* A side *flushes* (holds its binary and gray pointers and its copy of the far
  pointer at zero, and drops any registered beat) while it is in reset, while
  it sees the far side's ``rr``, or while its own ``rr`` is set.
* ``fa`` is 1 while the side flushes because it sees the far ``rr``, 0
  otherwise.
* A side clears its own ``rr`` once it is out of reset and it sees the far
  side's ``fa`` (the far side has flushed in response).
* A side *resumes* once it sees neither the far ``rr`` nor the far ``fa``, and
  its own ``rr`` is clear.
* The write side shows ``o_wr_ready = 0`` and the read side ``o_rd_valid = 0``
  while not resumed.

::

   wr_rst_n   ~~~\______/~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~
   wr rr      ~~~~~~~~~~~~~~~~~~~~~~~~~~\__________________________
   rd sees rr ____/~~~~~~~~~~~~~~~~~~~~~~~~~~~\____________________
   rd fa      ______/~~~~~~~~~~~~~~~~~~~~~~~~~~\___________________
   wr sees fa ________/~~~~~~~~~~~~~~~~~~~~~~~~~~~~~\______________
   wr_ready   ___________________________________________/~~~~~~~~
   rd_valid   ________________________________________(data)_______

Guarantees (tested in the unit testbench, properties in the RTL):

* the beat sequence read equals the beat sequence written since both sides
  last resumed, with no loss, duplicate or reorder;
* beats in flight at a reset of either side are discarded whole: a beat is
  either delivered intact or not at all;
* both sides resume from pointer zero together; no deadlock for any order or
  overlap of the two resets;
* no write when full, no read when empty; one gray bit changes per pointer
  step.

Flow control. The read side drains one beat per core cycle, four times the
highest write rate, so the FIFO fills only while the core side is not
resumed; then ``o_wr_ready`` falls and the stream is backpressured, never
dropped.

Timing constraints
------------------

``flow/feed_ctrl.sdc`` declares the three clocks as asynchronous clock groups.
The payload paths of C1 (register file read data into the read-side output
register), C2 and C3 (holding register into the capture register) get a
``set_max_delay`` of one destination clock period, datapath only, so that the
payload settles before the synchronized control bit enables the capture. All
inputs and outputs carry input and output delays of 20 % of their clock
period relative to their domain clock.
