Replication and decision (wts_frer)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The replication unit combines the parsed header, the filter result and the
forwarding result of every frame into the decision record ``frer_dec``,
exactly 8 cycles after ``prs_ph``. On the way it applies sequence generation
and splitting from the generation table. It completes every end record and
issues ``frer_end`` exactly 4 cycles after ``psfp_end`` (8 cycles after
``prs_end``). Recovery functions are not built yet. A frame whose generation
entry has recovery enabled only loses cut-through eligibility.

Decision
^^^^^^^^

Let ``p`` be the ingress port (``stream >> 1``) and ``G`` the generation
entry of the frame's handle, or an all-zero entry when the frame has no
handle.

1. Destinations. When the split mask of ``G`` is not 0 it replaces the
   forwarding result: the destination mask is the split mask without port
   ``p`` and without ports at or above ``NUM_PORTS``. Otherwise it is the
   ``dest`` of ``fdb_fr``.
2. Drop reason, first wins: ``PARSE`` (parsed ``drop``), the forwarding
   reason when ``fdb_fr`` drops with any reason but ``NO_DEST``, the filter
   reason when ``psfp_sf`` does not pass, and ``NO_DEST`` when the mask of
   step 1 is empty. With a split mask in use a ``NO_DEST`` drop of the
   forwarding result does not count, only the split destinations do.
3. Sequence generation. The frame is generated when ``G`` has generation
   enabled, the frame carries no R-TAG and it is not dropped. A generated
   frame takes the sequence counter of ``G`` as its sequence number, and the
   counter advances by one, wrapping from 0xFFFF to 0. A frame that is
   dropped or already carries an R-TAG leaves the counter unchanged.

.. list-table:: Decision record fields
   :header-rows: 1

   * - Field
     - Value
   * - ``stream``, ``tag``
     - From the parsed header
   * - ``drop``, ``reason``
     - Step 2
   * - ``dest``
     - Step 1, 0 when dropped
   * - ``prio``
     - ``ipv`` of ``psfp_sf`` when ``ipv_valid``, else the classified PCP
   * - ``ct_ok``
     - Express ingress stream and recovery not enabled in ``G``
   * - ``untag``
     - ``untag`` of ``fdb_fr``, 0 when dropped
   * - ``rtag_strip``
     - Strip mask of ``G`` AND ``dest`` when the frame carries an R-TAG,
       else 0
   * - ``rtag_insert``
     - ``dest`` when the frame is generated, else 0
   * - ``fi``
     - Frame info, below

The frame info holds the parsed VID, PCP, DEI, ``cls_tag``, ``num_tags``,
``rtag``, ``ptp_event``, ``ptp_offset``, ``ptp_msgtype``, ``ptp_domain`` and
``ptp_seq``, the low 80 bits of the ingress timestamp, the residence counter
value, ``handle_valid`` (``sid_hit``) and ``handle``. ``rtag_seq`` is the
generated sequence number for a generated frame and the parsed R-TAG sequence
number otherwise. ``rtag`` always describes the received frame.

Each generated frame sends one ``frer_stat`` event of kind ``GEN_FRAME`` with
``recovery`` 0 and ``index`` set to the handle.

Two frames of one handle in consecutive slots get consecutive numbers, because
the counter is written back before the next slot reads it.

End record
^^^^^^^^^^

``good`` is 1 when the end token has no receive error flag and ``psfp_end``
is good. ``reason`` is ``RX_ERROR`` for a receive error, else the reason of
``psfp_end``, else ``NONE``. All other fields are passed on unchanged.

Table GEN
^^^^^^^^^

The table id is ``WTS_TBL_GEN`` (4). Indexes run from 0 to 1,023, one entry
per stream handle.

.. list-table:: Generation entry
   :header-rows: 1

   * - Bits of TBL_DATA
     - Field
     - Meaning
   * - 0 (DATA0)
     - ``gen_en``
     - Sequence generation enable
   * - 1 (DATA0)
     - ``rcv_en``
     - Recovery enable
   * - 15:8 (DATA0)
     - ``rcv_index``
     - Recovery function, stored only
   * - 31:16 (DATA0)
     - ``seq``
     - Sequence number of the next generated frame
   * - 43:32 (DATA1 11:0)
     - ``split``
     - Split port mask, 0 for no splitting
   * - 59:48 (DATA1 27:16)
     - ``strip``
     - Ports that strip a received R-TAG

All other bits read as 0 and are ignored on write. ``READ`` returns the entry
with the present counter, ``WRITE`` replaces it (counter included), and other
operations answer ``BAD_OP``. An index above 1,023 answers ``BAD_INDEX``. The
table ``RECOVERY`` answers ``BAD_OP`` to every operation.

A header reads its entry 6 cycles after ``prs_ph`` and a generated frame
writes the counter back in the next cycle. A table write uses a cycle without
a write-back and a table read a cycle without a header read, so neither waits
more than one cycle. A header whose entry is read in the same cycle as a
table write, or later, sees the written entry. A table read in the cycle of a
write-back returns the advanced counter.

After ``rst_n`` the unit clears every entry in 1,024 cycles and then raises
``frer_init_done``. Table requests wait for it.

Registers
^^^^^^^^^

The window at 0x30000 holds no register yet. Every read and write in it
answers ``SLVERR`` one cycle after the request, and a read returns 0.
``frer_irq_latent`` stays 0.
