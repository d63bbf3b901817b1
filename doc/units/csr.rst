Register block
==============

``tn_csr`` decodes the APB4 bus and holds the registers of the register
description. It is split into the bus and global registers (``tn_csr``), the
admission, watchdog and port shaper configuration (``tn_csr_cfg``), the
scheduler and queue shaper configuration (``tn_csr_sch``) and the counters
(``tn_csr_cnt``). A read takes the address in the access cycle, each part
registers its own read data at the end of that cycle, and ``tn_csr`` ORs the
parts into ``o_prdata`` for the response.

Configuration
-------------

Every configuration register has a shadow copy, written by the bus, and an
active copy, loaded from the whole shadow set in the cycle of a commit. Both
copies are flops. The active copy feeds the other units in every cycle, and
the shadow copy must be complete at a commit, so a RAM would need a copy
loop that is not atomic.

A write merges the byte strobes into the addressed field once, using the
field's present value from the read multiplexer, and every register only
loads the merged word when it is addressed.

Queue counters
--------------

``Q_DROP_COUNT`` and ``Q_MARK_COUNT`` of every queue are held in one 64-bit
``tn_ram_1r1w`` entry, which at 128 queues is one 128 x 64 register-file
macro. Events for a queue are first added into a narrow waiting count of the
queue, 12 bits for drops and 10 bits for marks at 128 queues. A sweep reads
one entry per cycle and writes it back in the next cycle with the waiting
counts added and saturated, and clears the waiting counts of that queue. The
read and write addresses of one cycle always differ (``a_no_collision``).

The event rate rules out a read-modify-write per event, because one copy
drop lane can reach 16 queues in a cycle. The waiting counts are sized for
the largest number of events of one queue in a cycle (12 drops and 2 marks)
over two sweeps, and ``a_drop_wait`` and ``a_mark_wait`` check that they
never wrap.

A bus read of a queue counter takes the RAM read port in its access cycle,
so the sweep waits one cycle, and in the next cycle the entry is added to
the queue's waiting count as it was in the access cycle. If the sweep writes
the same entry in the access cycle, the RAM is not read and the write data is
used instead. The value read is the one that the counter held in the access
cycle, as for every other counter.

A clear sets the waiting count to the events of its own cycle and marks the
entry as zero until the sweep next writes it. A queue counter that reaches
``0xFFFFFFFF`` sets its saturation flop when the sweep writes it, so
``COUNTER_SAT`` can follow up to ``2 * NUM_QUEUES`` cycles late. The other
counters and the watermarks are flops with their own adders and compares.

Size
----

At full size (``make synth``, 128 queues) the block maps to 216,029 cells,
39,089 flops and one ``fakeregfile_128x64`` macro (31,985 um^2), with
+981 ps of setup slack.

============== ================================ ================================
part           cells, counters in flops         cells, counters in a RAM
============== ================================ ================================
``tn_csr_sch`` 132,423 (50.0%)                  117,563 (54.4%)
``tn_csr_cnt`` 97,689 (36.9%)                   66,575 (30.8%)
``tn_csr_cfg`` 30,589 (11.6%)                   27,876 (12.9%)
whole block    264,785, 43,890 flops            216,029, 39,089 flops
============== ================================ ================================

The shadow and active copies of the scheduler configuration (12,672 flops
each) and their load multiplexers are most of what remains in
``tn_csr_sch``. At the small size (``make synth-units``, 16 queues) the
counter entries are 1,024 bits, which the wrapper builds from flops, and
the block is 54,785 cells against 52,598 before.

Verification
------------

The testbench runs at both parameter ends::

   python3 -m pytest -q -n 2 dv/unit/test_csr.py

It checks every register against a model of the register description. The
saturation test loads the RAM entry of one queue directly, in the cycle after
the sweep has written it.
