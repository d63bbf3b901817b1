Registers
---------

The block has one APB4 slave on ``i_clk``. Addresses are 16-bit byte
addresses, every register is 32 bits wide and word aligned, and the two low
address bits are ignored. Bits above a field's width read as zero and ignore
writes. The C header ``sw/tn_regs.h`` carries the same map.

Access
~~~~~~

``o_pready`` is stretched on every access. A write completes in the second
cycle of its access phase (one wait state) and a read in the third (two wait
states). ``o_pslverr`` is asserted together with ``o_pready`` for any access
to an unmapped address and for a write to a read-only register. Such a write
changes nothing, and such a read returns zero. ``i_pstrb`` selects the bytes
that a write changes, and ``i_pprot`` is ignored.

Entries indexed by a priority group or class at or above ``NUM_CLASSES``, or
by a port at or above ``NUM_PORTS``, are mapped in every build. In a build
that does not have them they read as zero and ignore writes, without
``o_pslverr``.

The access types are:

====== =====================================================================
type   behavior
====== =====================================================================
RO     read-only, a write is answered with ``o_pslverr``
RW     read and write
W1C    a one written to a bit clears it
WC     a write with at least one byte strobe set clears the counter, and the
       written value is ignored
====== =====================================================================

Map
~~~

=========== ============== ================================ =================
base        last address   block                            index
=========== ============== ================================ =================
``0x0000``  ``0x003F``     global                           none
``0x0040``  ``0x007F``     ``DROP_COUNT``                   reason code
``0x0100``  ``0x01FF``     priority group configuration     group, stride 0x20
``0x0200``  ``0x02FF``     queue class configuration        class, stride 0x20
``0x0400``  ``0x07FF``     scheduler configuration          port * 8 + class,
                                                            stride 0x08
``0x1000``  ``0x11FF``     ``ING_CELLS``                    port * 8 + group
``0x1200``  ``0x13FF``     ``ING_DESC``                     port * 8 + group
``0x2000``  ``0x21FF``     ``Q_CELLS``                      port * 8 + class
``0x2200``  ``0x23FF``     ``Q_DESC``                       port * 8 + class
``0x2400``  ``0x25FF``     ``Q_DROP_COUNT``                 port * 8 + class
``0x2600``  ``0x27FF``     ``Q_MARK_COUNT``                 port * 8 + class
``0x2800``  ``0x29FF``     ``Q_WATERMARK``                  port * 8 + class
=========== ============== ================================ =================

Per-port arrays use eight entries per port whatever the value of
``NUM_CLASSES``, so the layout is the same in every build. Every address
outside these blocks is unmapped, and so are ``0x0028`` and ``0x002C``.

Global registers
~~~~~~~~~~~~~~~~

========== ================= ==== ============== ============================================
address    name              type reset          fields
========== ================= ==== ============== ============================================
``0x0000`` ``ID``            RO   ``0x544E0100`` [31:16] block code ``0x544E``, [15:8] major
                                                 version 1, [7:0] minor version 0
``0x0004`` ``PARAMS``        RO   see below      [4:0] ``NUM_PORTS``, [11:8] ``NUM_CLASSES``,
                                                 [19:16] log2 ``NUM_CELLS``, [27:24] log2
                                                 ``NUM_GROUPS``
``0x0008`` ``STATUS``        RO   0              [0] ``INIT_DONE``, set once the free lists
                                                 are built after reset
``0x000C`` ``CTRL``          RW   0              [0] ``COMMIT``, reads as zero
``0x0010`` ``IRQ_STATUS``    W1C  0              [0] ``INIT_DONE``, [1] ``FLUSH_DONE``,
                                                 [2] ``HEADROOM_DROP``
``0x0014`` ``IRQ_MASK``      RW   0              same bits as ``IRQ_STATUS``
``0x0018`` ``FLUSH``         RW   0              [p] flush port p
``0x001C`` ``FLUSH_DONE``    RO   0              [p] flush of port p is done
``0x0020`` ``SHARED_SIZE``   RW   see below      [15:0] shared pool, in cells
``0x0024`` ``DESC_RESERVE``  RW   0              [15:0] lossless descriptor reserve
``0x0030`` ``FREE_COUNT``    RO   live           [15:0] free cells
``0x0034`` ``SHARED_USED``   RO   live           [15:0] cells charged to the shared pool
``0x0038`` ``HEADROOM_USED`` RO   live           [15:0] cells charged to headroom
``0x003C`` ``DESC_USED``     RO   live           [15:0] committed descriptors
========== ================= ==== ============== ============================================

``PARAMS`` reads ``0x0C0F0810`` in the default build (16 ports, 32,768 cells,
8 classes, 4,096 groups) and ``0x080C0404`` in the smallest (4 ports, 4,096
cells, 4 classes, 256 groups). ``FREE_COUNT`` and the three used counts are
live copies of the accounting counts. They read ``NUM_CELLS`` and zero once
the initialization sweep has ended and the block is idle.

The reset value of ``SHARED_SIZE`` leaves every queue minimum and one
maximum packet (72 cells) per port outside the shared pool:

::

   SHARED_SIZE = NUM_CELLS - 16 * NUM_PORTS * NUM_CLASSES - 72 * NUM_PORTS

This is 29,568 (``0x7380``) in the default build and 3,552 (``0x0DE0``) in the
smallest.

Configuration and commit
~~~~~~~~~~~~~~~~~~~~~~~~

``SHARED_SIZE``, ``DESC_RESERVE`` and every register of the priority group,
queue class and scheduler blocks are held twice. A write goes to the shadow
copy and a read returns the shadow copy. The units use only the active copy
(``o_glb_cfg``, ``o_pg_cfg``, ``o_q_cfg`` and ``o_sch_cfg``). A write of 1 to
``CTRL.COMMIT`` copies every shadow register to the active copy at the clock
edge that completes the write, so the units always see one consistent set.
Both copies reset to the values in the tables. ``FLUSH`` and ``IRQ_MASK``
have no shadow and act at the edge that completes their write.

Alpha fields hold an alpha code as defined in `Alpha`_.

Priority group configuration
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Group ``g`` is placed at ``0x0100 + 0x20 * g``. A group's settings apply to
that group on every ingress port.

====== ================ ========== ========== ======================================
offset name             bits       reset      meaning
====== ================ ========== ========== ======================================
0x00   ``PG_LOSSLESS``  [0]        0          the group is lossless
0x04   ``PG_MIN``       [15:0]     16         guaranteed cells per (port, group)
0x08   ``PG_HEADROOM``  [15:0]     0          headroom cells per (port, group)
0x0C   ``PG_XOFF``      [15:0]     ``0xFFFF`` static XOFF threshold on shared cells
0x10   ``PG_XON``       [15:0]     ``0xFFFF`` XON threshold on shared cells
0x14   ``PG_ALPHA``     [3:0]      7          alpha code of the group's shared limit
0x18   ``PG_DESC_XOFF`` [15:0]     ``0xFFFF`` XOFF threshold on descriptors
0x1C   ``PG_DESC_XON``  [15:0]     ``0xFFFF`` XON threshold on descriptors
====== ================ ========== ========== ======================================

Queue class configuration
~~~~~~~~~~~~~~~~~~~~~~~~~

Class ``c`` is placed at ``0x0200 + 0x20 * c``. A class's settings apply to
the queue of that class on every egress port.

====== ================== ========== ========== ======================================
offset name               bits       reset      meaning
====== ================== ========== ========== ======================================
0x00   ``Q_LOSSLESS``     [0]        0          the class is lossless
0x04   ``Q_MIN``          [15:0]     16         guaranteed cells per queue
0x08   ``Q_ALPHA_GREEN``  [3:0]      7          alpha code for green packets
0x0C   ``Q_ALPHA_YELLOW`` [3:0]      6          alpha code for yellow packets
0x10   ``Q_ALPHA_RED``    [3:0]      5          alpha code for red packets
0x14   ``Q_DESC_MIN``     [15:0]     16         guaranteed descriptors per queue
0x18   ``Q_DESC_ALPHA``   [3:0]      7          alpha code of the descriptor limit
0x1C   ``Q_MARK``         [15:0]     ``0xFFFF`` ECN mark threshold in cells
====== ================== ========== ========== ======================================

Scheduler configuration
~~~~~~~~~~~~~~~~~~~~~~~

The queue of egress port ``p`` and class ``c`` is placed at
``0x0400 + 0x08 * (8 * p + c)``.

====== ============= ========== ======= ==========================================
offset name          bits       reset   meaning
====== ============= ========== ======= ==========================================
0x00   ``QUANTUM``   [15:0]     1536    DWRR quantum in bytes
0x04   ``GROUP``     [2:0]      0       strict priority group, higher served first
====== ============= ========== ======= ==========================================

Counters
~~~~~~~~

====================== ====== ======== ============================================
register               type   width    content
====================== ====== ======== ============================================
``DROP_COUNT[r]``      WC     32       drops and discards with reason code ``r``
``ING_CELLS[i]``       RO     16       cells charged to (port, group), minimum,
                                       shared and headroom parts together
``ING_DESC[i]``        RO     16       descriptors charged to (port, group)
``Q_CELLS[i]``         RO     16       cells in the queue
``Q_DESC[i]``          RO     16       descriptors in the queue
``Q_DROP_COUNT[i]``    WC     32       drops and discards of copies for the queue
``Q_MARK_COUNT[i]``    WC     32       copies ECN-marked in the queue
``Q_WATERMARK[i]``     WC     16       highest ``Q_CELLS`` value since reset or
                                       since the last write
====================== ====== ======== ============================================

``ING_CELLS``, ``ING_DESC``, ``Q_CELLS`` and ``Q_DESC`` are live copies of
the accounting counts. Reading never clears a register. The 32-bit counters wrap to zero past
``0xFFFFFFFF``, and a write clears them. A write to ``Q_WATERMARK`` loads the
queue's current cell count instead of zero.

Every drop event and every flush discard adds one to ``DROP_COUNT`` of its
reason code. When the event names a queue it also adds one to that queue's
``Q_DROP_COUNT``. Up to four events (two drops and two discards) can reach one
counter in one cycle, and every one of them is counted. An event is added at
the second clock edge after the cycle in which ``tn_csr`` receives it, and a
clear takes effect at the edge that completes its write. An event added at the
same edge as a clear is kept, so no event is lost.

The reason codes are listed in `Drop reasons`_. Codes 12 to 15 are not
used, and their counters stay zero.

Interrupts
~~~~~~~~~~

An ``IRQ_STATUS`` bit is set at the clock edge that ends the cycle of its
event. ``o_irq`` is a level. It is asserted one cycle after any bit is set in
both ``IRQ_STATUS`` and ``IRQ_MASK``, and it falls one cycle after the last
such bit is cleared or masked.

=== ================== ==========================================================
bit name               set when
=== ================== ==========================================================
0   ``INIT_DONE``      ``STATUS.INIT_DONE`` rises
1   ``FLUSH_DONE``     any bit of ``FLUSH_DONE`` rises
2   ``HEADROOM_DROP``  a packet is dropped with ``DROP_HEADROOM``, which means a
                       lossless group's headroom is set too small
=== ================== ==========================================================

A bit whose event occurs in the same cycle as its W1C clear stays set.

Port flush
~~~~~~~~~~

Writing 1 to ``FLUSH[p]`` starts the flush of egress port ``p`` (see `Egress
port flush`_) at the edge that completes the write, and writing 0 ends it.
``FLUSH_DONE[p]`` is set when ``FLUSH[p]`` is set and, for at least four
consecutive cycles, the port's queues and egress pipeline have been empty and
no packet for the port has been between the decision and its queue. It is set
in the cycle after the fourth such cycle. The internal status signals come
from different pipeline points, and the four quiet cycles cover the gap
between them. ``FLUSH_DONE[p]`` clears in the cycle after ``FLUSH[p]`` is
written to 0 or the port stops being quiet.
