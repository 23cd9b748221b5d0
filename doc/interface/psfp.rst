Stream filters (wts_psfp)
~~~~~~~~~~~~~~~~~~~~~~~~~

The stream filter unit holds 1,024 stream filters indexed by stream handle.
For every parsed header it issues the filter result ``psfp_sf`` exactly 4
cycles after ``prs_ph``, and for every end token the end record ``psfp_end``
exactly 4 cycles after ``prs_end``. Stream gates and flow meters are not built
yet: their fields are stored in the filter entry but have no effect.

Header time
^^^^^^^^^^^

A filter applies to a frame when all of these hold:

* the frame has a stream handle (``sid_hit``)
* the filter of that handle is valid
* the priority mask has the bit of the frame's classified PCP set (bit 0 for
  PCP 0)

A frame to which no filter applies passes and is not counted. A frame whose
filter applies is blocked when the filter's blocked latch is set, and then
``psfp_sf`` carries ``pass`` 0 with reason ``PSFP_BLOCKED``. Otherwise it
passes. ``ipv_valid`` is 0.

The unit keeps one context per ingress stream, written at header time and
read by the end token of the same frame: whether the filter applies, the
handle, the header verdict, the maximum SDU and the block enable. The end
check uses these values even if the filter is written between header and
end. The context relies on the order of tokens within a stream (the end token
of a frame comes before the header token of the next frame of that stream).

End time
^^^^^^^^

The maximum SDU check runs on every frame whose filter applied and that has
no receive error (fcs, oversize, macerr or overflow flag). The frame is
oversize when the maximum SDU is not 0 and the stored length is above it. An
oversize frame is dropped with ``PSFP_SDU``, and when the filter has
blocking enabled its latch is set.

.. list-table:: End record fields set by the unit
   :header-rows: 1

   * - Case
     - ``good``
     - ``reason``
   * - No filter applies
     - 1
     - ``NONE``
   * - Oversize
     - 0
     - ``PSFP_SDU``
   * - Blocked at header time, not oversize
     - 0
     - ``PSFP_BLOCKED``
   * - Otherwise
     - 1
     - ``NONE``

All other end record fields are passed on unchanged. The unit sets ``good``
and ``reason`` from its own verdict only, so a frame with a receive error can
leave with ``good`` 1 here. The decision unit completes the record.

Blocked latch
^^^^^^^^^^^^^

A latch set by an end token is seen by every header token in a later slot. A
header token in the same slot as that end token still sees the old value.
``psfp_irq_blocked`` pulses for one cycle when an end token sets a latch that
was clear. Writing the filter entry loads the latch from the ``blocked`` bit
of the written data, so writing 0 clears it and writing 1 blocks the stream.
When a write and an end token meet on one latch in the same cycle, the latch
is set.

Statistics
^^^^^^^^^^

The unit sends one ``psfp_stat`` event for every end token whose filter
applied. ``filter`` is the handle and ``match`` is 1. ``pass`` is 1 when the
frame passed the filter and has no receive error. ``sdu_drop`` is 1 for an
oversize frame. ``gate_drop`` and ``meter_drop`` are 0.

Table FILTER
^^^^^^^^^^^^

The table id is ``WTS_TBL_FILTER`` (3). Indexes run from 0 to 1,023.

.. list-table:: Stream filter entry
   :header-rows: 1

   * - Bits of TBL_DATA
     - Field
     - Meaning
   * - 0 (DATA0)
     - ``valid``
     - The filter is in use
   * - 1 (DATA0)
     - ``block_en``
     - An oversize frame sets the blocked latch
   * - 2 (DATA0)
     - ``blocked``
     - Blocked latch
   * - 15:8 (DATA0)
     - ``pmask``
     - One bit per classified PCP
   * - 26:16 (DATA0)
     - ``max_sdu``
     - Maximum stored length in bytes, 0 for no limit
   * - 37:32 (DATA1 5:0)
     - ``gate_id``
     - Stream gate, stored only
   * - 47 (DATA1 15)
     - ``gate_en``
     - Stream gate enable, stored only
   * - 56:48 (DATA1 24:16)
     - ``meter_id``
     - Flow meter, stored only
   * - 63 (DATA1 31)
     - ``meter_en``
     - Flow meter enable, stored only

All other bits read as 0 and are ignored on write. ``READ`` returns the entry
with the present latch, ``WRITE`` replaces it, and other operations answer
``BAD_OP``. An index above 1,023 answers ``BAD_INDEX``. The tables
``SGATE_LIST`` and ``METER`` answer ``BAD_OP`` to every operation.

A header reads its filter in the second cycle of its slot, and a table request
uses any other cycle, so it never waits more than one cycle for the RAM. A
header whose filter is read after the write cycle sees the new entry.

After ``rst_n`` the unit clears every filter in 1,024 cycles and then raises
``psfp_init_done``. Table requests wait for it. Reset clears every latch.

Registers
^^^^^^^^^

The window at 0x20000 holds no register yet. Every read and write in it
answers ``SLVERR`` one cycle after the request, and a read returns 0.
