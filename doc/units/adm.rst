tn_adm
======

tn_adm keeps the ingress and egress accounting in flops and decides two
packets per cycle against the admission rules of the interface specification.
It is built from three modules. ``tn_adm`` holds the decision pipeline and the
queue and descriptor counters. ``tn_adm_ing`` holds the ingress counters (Imin,
Ishr, Ihdr per port and priority group), the global S and H, the free shared
count, XOFF and doom. ``tn_adm_alpha`` is the alpha shifter, a 16-way mux used
for every alpha term.

Decision pipeline
-----------------

The pipeline never stalls. A descriptor presented on ``i_pkt`` in cycle *c*
leaves on ``o_enq``, ``o_rel``, ``o_drop_evt`` and ``o_mark_evt`` in cycle
*c+5*, with lane order kept.

========== ======= ==============================================================
stage      cycle   work
========== ======= ==============================================================
input      c+1     ``i_pkt`` registered
config     c+1     class and group profile selected, fixed drop rules (error,
                   multicast, bad destination, flush), alpha shifts of FSc and FDc
lookup     c+2     Qc and Qd of the packet's queue and Dused registered (128-way
                   mux), queue thresholds summed
slack      c+3     room left under each limit computed with every update missed
                   by the lookup
decision   c+4     pending charges of the previous cycle applied, lane 1 picked
                   between its two precomputed outcomes
output     c+5     registered outputs, counters updated at the end of the cycle
========== ======= ==============================================================

The configuration (``i_pg_cfg``, ``i_q_cfg``, ``i_glb_cfg``) and ``i_flush``
are sampled once per packet in the config stage, so every packet sees one
consistent set even when a commit lands while it is in the pipeline.

Forwarding
----------

The counters are updated from the output registers and from the registered
``i_deq``. A packet looks its queue up two cycles before its decision, so it
misses the updates of two cycles plus the charges of the packets decided in
the cycle just before its own. The slack stage adds the two missed updates
(admissions and dequeues) to the looked-up values and subtracts them from the
thresholds, which gives the room left under each limit. The decision stage
then compares the room with the charges still pending from the previous
cycle. The slack stage holds a small sum of the missed updates and one 22-bit
three-input add per path, and the decision stage a small sum and one compare.

Lane 1 is compared twice, once with lane 0's charge and once without, and the
result is picked when lane 0's outcome is known. The decision therefore
matches the sequential rules exactly for Qc, Qd and Dused, including every
earlier packet. A decision in cycle *c+4* sees every dequeue presented on
``i_deq`` up to cycle *c+2*. Later dequeues are seen by later packets only,
which can only make a decision stricter.

FSc and FDc come from registered counts. The FSc used by a packet was
computed from S as it stood four cycles before the decision, within the 8
cycles that ``FREE_MARGIN`` covers.

Counter timing
--------------

Up to two charges and two frees can hit one ingress counter in a cycle. They
are merged in the order charges (lane 0, lane 1), then frees (lane 0, lane 1),
each step following the rules from the result of the one before. The same
holds for queue and descriptor counters, with admissions before dequeues.

=============================== =================================================
input in cycle *t*              visible in cycle
=============================== =================================================
``i_charge``, ``i_free``        *t+2* on ``o_ing_cells``, *t+3* on
                                ``o_shared_used`` and ``o_headroom_used``
``i_deq``                       *t+2* on ``o_q_cells``, ``o_q_desc``,
                                ``o_ing_desc``, ``o_desc_used``
admitted packet on ``o_enq``    one cycle after ``o_enq``
=============================== =================================================

``o_port_busy[p]`` is registered and set from the cycle after the config stage
of a packet for port *p* that passed the fixed drop rules until the cycle its
enqueue is presented. A packet that reaches the config stage while its port is
under flush is dropped and never sets the bit.

XOFF and doom
-------------

XOFF and doom are registered from the registered counters. The threshold
``min(xoff, alpha * FSc)`` is held per priority group, because the group
profile is shared by every port.

The unit testbench measured the XOFF latency after the ingress counter
(``o_ing_cells``) crosses the threshold:

=========================================== ========
threshold that is crossed                   latency
=========================================== ========
static XOFF threshold or descriptor count   1 cycle
alpha term through a falling free pool      3 cycles
=========================================== ========

Both are within the 8-cycle limit. The charge on ``i_charge`` reaches the
counter two cycles after it is presented.

Handshake
---------

``o_pkt_ready`` is the registered AND of ``i_enq_ready`` and ``i_rel_ready``.
Because the pipeline holds five cycles of packets and one more can arrive after
a ready drops, at most 14 lane entries follow a drop, within ``PKT_SKID``. An
assertion counts the entries sent while each ready is low.

Assertions
----------

* No ingress, queue, descriptor, S or H counter wraps in either direction.
* Imin is never raised above the group minimum.
* The ingress parts add up to the ingress cell count.
* No descriptor arrives after ``o_pkt_ready`` was low.
* Entries sent while a receiver's ready is low stay within ``PKT_SKID``.
* Every output lane carries the packet that arrived exactly five cycles
  earlier, which checks lane order.

Verification
------------

``dv/unit/test_adm.py`` runs against ``dv/unit/adm_model.py``, a cycle model
written from the rules. The model decides packets one at a time in lane
order with running counts, so it contains no forwarding logic. Every output
and counter is compared in every cycle. The tests run with
``pytest dv/unit/test_adm.py`` at 4 ports, 4,096 cells and 4 classes and at
16 ports, 32,768 cells and 8 classes.

Known limitations
-----------------

* The decision ignores dequeues of the last two cycles before it, as described
  above.
* The lookup and slack stages carry a 128-way mux and a four-input sum. They
  have not been timed in the flow yet.
