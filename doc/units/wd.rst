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
tick at once instead of a wrap through 65,536 cycles.

A queue is stuck while its class is enabled, its pause is high, it holds a
packet and its port is not flushed. The timer of a stuck queue adds one at
every tick and saturates. It is cleared in every cycle in which the queue
is not stuck, and while the queue is in the storm state. A stuck queue whose
timer has reached ``time_limit`` enters the storm state at the next edge,
with the action given by ``drop`` at that moment. The action is held in the
two state flops (``drop_r``, ``fwd_r``), so a change of ``drop`` during a
storm does not turn a drained queue into a forwarded one.

In the storm state the recovery count adds one at every tick while the
queue's pause is low and is cleared while it is high. The state is left at
the next edge when pause is low and the count has reached ``recovery``, or
when the class is disabled. A flush changes nothing in the storm state.

Each stage holds one 16-bit increment and one 16-bit compare per queue. The
unit has ``2 * WD_TIME_W + 4`` flops per queue, 4,608 at 128 queues.

Verification
------------

The testbench runs at 4 ports and 4 classes and at 16 ports and 8 classes::

   python3 -m pytest -q -n 2 dv/unit/test_wd.py

It drives ``tn_wd`` from a cycle model written from the interface rules and
compares all four outputs with the model in every cycle. The scenario tests
also check the storm and restore cycles against the window formula of the
specification, which does not depend on the model.

========================= ===================================================
test                      check
========================= ===================================================
``storm_window``          24 storms with prescalers of 0 to 12 and limits of
                          0 to 9, both actions, each inside its window
``restore_on_xon``        a short gap in pause keeps the storm, a longer one
                          ends it inside the recovery window
``pause_clears_in_time``  pause held to the last tick, to the cycle after it,
                          and one cycle longer, only the last trips, in the
                          exact cycle
``neighbours_and_flush``  only the stuck queue trips, an empty paused queue
                          and a flushed port do not, a flush keeps a storm
``prescaler_range``       one tick per microsecond (``i_wd_prescale`` = 424),
                          then a prescaler change while timers run
``random_inputs``         random pause, backlog, flush, prescaler and class
                          settings for about 25,000 cycles
========================= ===================================================

Both parameter sets passed. Faulting the trip compare (``>`` for ``>=``)
made four of the six tests fail at the small size. No formal proof of
``tn_wd`` has been run.
