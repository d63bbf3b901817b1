PFC watchdog
============

``tn_wd`` keeps a timer, a recovery count and a storm state for every queue,
and one prescaler shared by all of them. The rules it implements, with the
exact cycle at which a storm is entered and left, are given in the interface
specification under "PFC watchdog". Its outputs go to ``tn_sch``,
``tn_egr``, ``tn_adm`` and ``tn_csr`` as described in the microarchitecture
manual under "Watchdog and shaping".

Ports
-----

==================== === ======================================= =========================================
port                 dir type                                    meaning
==================== === ======================================= =========================================
``i_wd_prescale``    in  ``[WD_PRESCALE_W-1:0]``                 a tick every ``i_wd_prescale + 1`` cycles
``i_wd_cfg``         in  ``tn_wd_class_cfg_t [NUM_CLASSES-1:0]`` enable, action, time limit and recovery
``i_pause``          in  ``[NUM_PORTS-1:0][NUM_CLASSES-1:0]``    received pause
``i_q_backlog``      in  ``[NUM_QUEUES-1:0]``                    queue holds a packet, from ``tn_qm``
``i_flush``          in  ``[NUM_PORTS-1:0]``                     port under flush
``o_wd_drop``        out ``[NUM_QUEUES-1:0]``                    storm state, queue drained
``o_wd_fwd``         out ``[NUM_QUEUES-1:0]``                    storm state, pause ignored
``o_wd_storm_evt``   out ``[NUM_QUEUES-1:0]``                    one-cycle pulse, storm entered
``o_wd_restore_evt`` out ``[NUM_QUEUES-1:0]``                    one-cycle pulse, storm left
==================== === ======================================= =========================================

Every output is a flop. The event pulses are high in the first cycle in
which the state is seen on ``o_wd_drop`` or ``o_wd_fwd``, or the first cycle
in which it is gone.

Operation
---------

The prescaler counts from zero after reset and ticks in the cycle in which
its count has reached ``i_wd_prescale``, then starts again. It compares with
``>=``, so a smaller prescaler written while the count is above it gives a
tick at once instead of a wrap through 65,536 cycles. A tick count of
``$clog2(NUM_QUEUES + 1)`` bits adds one at every tick and wraps.

A queue is stuck while its class is enabled, its pause is high, it holds a
packet and its port is not flushed. Outside the storm state a queue counts
while it is stuck, and in the storm state it counts while its pause is low.

The timer, the recovery count and the tick stamp of every queue are held in
one ``tn_ram_1r1w`` entry. A sweep reads entry ``sweep_r`` in every cycle and
writes it back one cycle later, as entry ``visit_r``, so every queue is
visited once every ``NUM_QUEUES`` cycles and the read and write addresses of
one cycle always differ (``a_no_collision``). At 128 queues the entry is
40 bits wide, which the wrapper places in one 128 x 64 register-file macro.
Beside the RAM every queue has one flop, ``broken_r``, that is set in any
cycle in which the queue does not count or changes state, and cleared at its
visit.

At a visit the ticks since the last visit are the tick count less the stored
stamp. If ``broken_r`` is clear and the queue counts in the visit cycle, the
timer (or the recovery count in the storm state) adds them and saturates,
and otherwise it restarts from zero. A stuck queue whose timer has reached
``time_limit`` enters the storm state at the next edge, with the action given
by ``drop`` at that moment. A queue in the storm state whose pause is low and
whose recovery count has reached ``recovery`` leaves it at the next edge.
Because a count restarts at the first visit after its condition starts, the
ticks between that start and the visit are lost, and a decision waits for
the next visit, so detection and recovery take up to
``2 * NUM_QUEUES - 2`` cycles longer than an exact timer. They never take
less. The specification gives the resulting window.

Clearing ``enable`` ends a storm at the next edge in every queue of the
class, without waiting for a visit. A flush changes nothing in the storm
state. The action is held in the two state flops (``drop_r``, ``fwd_r``), so
a change of ``drop`` during a storm does not turn a drained queue into a
forwarded one.

The unit has one subtractor for the elapsed ticks, one 17-bit adder and two
16-bit comparators for all queues. Its flops are ``drop_r``, ``fwd_r``,
``broken_r`` and the two event pulses for every queue, 640 at 128 queues,
and the sweep, prescaler and tick count.

At full size (``make synth``, 128 queues) the unit maps to 5,265 cells, 679
flops and one ``fakeregfile_128x64`` macro, 1,006 um^2 with the macro, with
+1,030 ps of setup slack. With a timer and a recovery count in flops for
every queue it was 46,930 cells, 4,624 flops and 5,928 um^2. At the small
size (``make synth-units``, 16 queues) the entries are 592 bits, which the
wrapper builds from flops, and the unit is 4,616 cells against 4,371
before.

Verification
------------

The testbench runs at 4 ports and 4 classes and at 16 ports and 8 classes::

   python3 -m pytest -q -n 2 dv/unit/test_wd.py

It drives ``tn_wd`` from a cycle model of the sweep described above and
compares all four outputs with the model in every cycle. The scenario tests
also check the storm and restore cycles against the window of the
specification, which does not depend on the model.

========================= ===================================================
test                      check
========================= ===================================================
``storm_window``          24 storms with prescalers of 0 to 12, limits of 0
                          to 9 and random sweep phases, both actions, each
                          inside its window
``restore_on_xon``        a short gap in pause keeps the storm, a longer one
                          ends it inside the recovery window
``pause_clears_in_time``  at 16 phases of the sweep, pause held for the time
                          limit never trips, pause held to the end of the
                          window always trips inside it, and lengths between
                          follow the model
``neighbours_and_flush``  only the stuck queue trips, an empty paused queue
                          and a flushed port do not, a flush keeps a storm
``prescaler_range``       one tick per microsecond (``i_wd_prescale`` = 424),
                          then a prescaler change while timers run
``random_inputs``         random pause, backlog, flush, prescaler and class
                          settings for about 25,000 cycles
========================= ===================================================

Both parameter sets passed. The unit has seven rows in the mutant table.
Rows 34, 35 and 39 to 41 (the sweep's tick count, prescaler, storm state,
recovery compare and elapsed ticks) and row 119 (the prescaler reset) are
each killed by their named testcase. Row 120 stores an all-ones timer
during a storm and is proved equivalent by the miter of the mutant runner,
because the leave from a storm sets ``broken_r`` and the next visit restarts
the count without reading the stored timer. Rows 34, 40 and 41 were redrawn
in place when the timers moved into a RAM, and rows 119 and 120 hold the
first faults of rows 34 and 41. No formal proof of ``tn_wd`` has been run
beyond that of row 120.
