Sensor conditioning
===================

``feed_sense`` (core domain) takes beats from the C1 read side, one per core
cycle, and never stalls (``i_rd_ready`` is tied to 1). It serves two inputs:
temperature (input 0) and dissolved oxygen (input 1).

::

   beat {tuser, tdata}
        |
        v
   channel map --(other channel)--> OTHER_CNT
        |
        v  code = tdata[11:0] (tdata[15:12] != 0 -> rail fault, code 4095)
   checks: rail, loop, spike, stale  -->  fault state, cause bits, IRQ
        |
        v
   median of three (codes)
        |
        v
   scale: sat16(((code * GAIN) >>> 12) + OFFSET)      signed Q8.8
        |
        v
   IIR: acc += ((x << 8) - acc) >>> IIR_SHIFT; value = acc >>> 8
        |
        v
   {value, healthy, update} to the fuzzy engine

Channel map
-----------

``SENSE_CHAN`` of each input names its ``tuser`` channel (reset: temperature
0, oxygen 1). A beat whose channel matches neither input adds one to
``OTHER_CNT`` and is dropped. If both inputs name the same channel, the beat
goes to both. ``ADC_W`` = 12: the code is ``tdata[11:0]``; a beat with any of
``tdata[15:12]`` set is out of range and is treated as code 4095 (so it fails
the rail check).

Checks
------

All checks work on codes, per input, on each sample of that input.

.. table::

   =====  =============================================  ===================
   Cause  Condition                                      Flagged at
   =====  =============================================  ===================
   RAIL   ``code <= RAIL_LO`` or ``code >= RAIL_HI``     that sample
   LOOP   ``code < LOOP_MIN`` (0 disables)               that sample
   SPIKE  sample ``x[n]`` with ``x[n]-x[n-1] > TH`` and  sample ``n+1``
          ``x[n]-x[n+1] > TH``, or ``x[n-1]-x[n] > TH``
          and ``x[n+1]-x[n] > TH`` (``TH = SPIKE_TH``)
   STALE  no sample of the input for ``STALE_LIMIT``     ``STALE_LIMIT``
          core cycles (0 disables); flagged once, the    cycles after the
          next sample counts toward recovery             last sample
   =====  =============================================  ===================

RAIL, LOOP and SPIKE are flagged within two samples of their onset, inside
the specification's target of eight samples. STALE has no sample to count
by: it is flagged ``STALE_LIMIT`` core cycles after the last sample of the
input (10 ms by default), and after a core reset ``STALE_LIMIT`` cycles after
the reset if the input delivers nothing (the reset counts as a sample).
Enabling the check (``STALE_LIMIT`` written from 0 to a nonzero value) also
counts as a sample: a disabled check supervised nothing, so the first STALE
can come ``STALE_LIMIT`` cycles after the write at the earliest. A change
between two nonzero limits keeps counting from the last sample; the new limit
applies one core cycle after the write.

Fault state. Each input has a ``faulted`` flag and a clean-sample counter.
An arrival (sample ``k``) is *clean* when sample ``k`` passes RAIL and LOOP
and the SPIKE check evaluated at this arrival (about sample ``k-1``) passes.
A flagged cause sets ``faulted``, sets its sticky cause bit in
``SENSE_CAUSE`` and the input's IRQ bit (``T_FAULT``, ``O_FAULT``), and
zeroes the counter. A clean arrival increments the counter; when the counter
reaches ``RECOVER`` the flag clears (``RECOVER = 0`` behaves as 1). After a
core reset each input is faulted (no data yet, no cause bit) until
``RECOVER`` clean samples have arrived. ``healthy = !faulted``.

The first sample after a core reset has no neighbours: it fills the whole
history (``x[n-2] = x[n-1] = x[n]``), so it is never a spike and the
median of three returns it.

Median, scaling, filter
-----------------------

Every sample of an input, faulty or not, moves the median window and the
filter; a faulted input is simply not used (the feed falls back to SAFE_FEED),
and ``RECOVER`` clean samples refill the window.

* Median of the last three codes: ``med = median(x[n-2], x[n-1], x[n])``.
  The median lags one sample and removes a single spike from the value path.
* Scaling: ``prod = med * GAIN`` (12-bit unsigned by 16-bit signed, exact),
  ``lin = (prod >>> 12) + OFFSET`` (arithmetic shift, floor), then saturate
  to ``[-32768, 32767]``: the result ``x`` is signed Q8.8 (degC or ppm).
* IIR: the accumulator ``acc`` is signed Q8.16 (24 bits). The first sample
  after reset loads ``acc = x << 8``; later samples do
  ``acc = acc + (((x << 8) - acc) >>> IIR_SHIFT)`` with ``IIR_SHIFT`` 0..7
  (0 = no smoothing; the reference's averaging filter is ``IIR_SHIFT = 1``).
  The published value is ``acc >>> 8`` (floor). ``acc`` cannot leave the
  Q8.8 range because it moves toward ``x``.
* The filter is not re-seeded when a fault ends, so faulty samples leave a
  residue of ``(1 - 2^-IIR_SHIFT)^RECOVER`` of their deviation when the input
  turns healthy: negligible at the defaults (``2^-16``), large for
  ``IIR_SHIFT = 7`` with ``RECOVER = 16``. Choose ``RECOVER`` of at least
  ``8 * 2^IIR_SHIFT`` samples when heavy smoothing is used.

Each processed sample pulses ``update`` for its input after the value and
``healthy`` are updated. Latency from a beat at the FIFO output to the
update is at most 8 core cycles.

Default calibration
-------------------

Front end (assumed here, set by the registers): a 12-bit ADC with 3.3 V full
scale.

* Temperature (reference III.1.4, sensor range -45 to 60 degC, conditioned
  over the full ADC range): ``T = -45 + code * 105 / 4096`` degC.
  ``GAIN = 26880`` (6.5625 Q8.8 LSB per code, times 4096), ``OFFSET =
  -11520`` (-45.0). Code 4095 gives 59.97 degC.
* Dissolved oxygen (reference III.1.5, 4-20 mA for 0-8 ppm into 125 ohm,
  0.5-2.5 V): 4 mA is code 620.6, 20 mA code 3103.0. ``GAIN = 3379``
  (0.825 LSB per code, times 4096), ``OFFSET = -512`` (-2.0 ppm).
  ``LOOP_MIN = 620``: a code below it means a loop current below 4 mA. A
  genuine 0 ppm reading sits at this threshold; lower ``LOOP_MIN`` (for
  example 590, 3.8 mA) if sensor noise trips it.

.. table::

   ===============  ========  ==========  =========================
   Register field   Temp      Oxygen      Meaning
   ===============  ========  ==========  =========================
   CHAN             0         1           tuser channel
   RAIL_LO/HI       16/4079   16/4079     rail codes
   LOOP_MIN         0 (off)   620         4 mA code
   SPIKE_TH         200       200         codes
   GAIN             26880     3379        Q8.8 per code x 4096
   OFFSET           -11520    -512        Q8.8
   IIR_SHIFT        1         1
   RECOVER          16        16          clean samples
   STALE_LIMIT      4000000   4000000     core cycles (10 ms)
   ===============  ========  ==========  =========================

Unit ports
----------

``feed_sense``: ``i_clk``, ``i_rst_n``; FIFO read side ``i_beat_valid``,
``i_beat`` (``{tuser, tdata}``, ``BEAT_W`` bits); ``i_cfg[N_INPUTS]``
(``sense_cfg_t`` per input, from ``feed_regs``); outputs ``o_sense``
(``sense_out_t`` per input, registered), ``o_update[N_INPUTS]`` (one-cycle
pulses), ``o_cause_evt[N_INPUTS][N_CAUSE]`` (one-cycle pulse when a cause is
flagged), ``o_other_evt`` (a beat on another channel).
