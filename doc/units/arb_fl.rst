Write arbiter and free lists
============================

tn_arb
------

tn_arb is the combinational cyclic-priority decision board of the thesis
"Multicast Packet Switching: Scheduling, Contention Resolution, Modeling, and
Architecture" (Chapter 3, Section 3.2), in its form with a horizontal
forbidden signal. Rows are requesters and columns are grants. Each column
has its own request vector, so row ``r`` takes part in column ``g`` only
when ``i_req[g][r]`` is set. A cell grants when its row requests the column,
the vertical forbidden signal from the rows above shows the column still
open, and the horizontal forbidden signal from the columns to its left shows
the row not yet granted. Each column therefore goes to at most one row and
each row wins at most one column.

The ring of the original board is unrolled into ``2 * NUM_REQ - 1`` rows.
Row ``k`` stands for requester ``k mod NUM_REQ``, and only the copy that
lies between the first-priority row and the next ``NUM_REQ - 1`` rows is
active, so the board has no structural combinational loop. Grants depend
combinationally on ``i_req`` and the priority register only.

The priority register ``first_r`` is reset to row 0. In a cycle with at
least one grant it moves to the row after the last granted row in priority
order. In a cycle without a grant it holds.

Two instances are used. tn_sch takes the grants combinationally
(``GNT_REG`` = 0) and leaves the qualifying inputs at their defaults. The
cell write path in tn_top sets ``GNT_REG`` = 1, so the grant outputs are
registered and every input comes from a flop of another unit. In front of
the board, column ``g`` drops the request of row ``r`` in these cases:

* ``i_req_cell[r]`` is set and ``i_cell_ok[g]`` is low;
* ``i_req_last[r]`` is set and ``i_last_ok`` is low;
* with registered grants, row ``r`` was granted in the cycle before, because
  its request register still shows the cell that the grant is popping.

The decision rules and the grant bound below apply to the requests left
after this step.

.. list-table:: tn_arb parameters
   :header-rows: 1

   * - Parameter
     - Default
     - Use
   * - ``NUM_REQ``
     - 16
     - requesters (rows)
   * - ``NUM_GNT``
     - 2
     - grant columns
   * - ``GNT_REG``
     - 0
     - register the grant outputs and leave out the rows granted in the cycle
       before

Decision rules
~~~~~~~~~~~~~~

The following hold in every cycle and are checked by assertions in the
module and by the testbench:

* a column grants at most one row, and only a row that requests it;
* a row wins at most one column;
* a column that grants nothing leaves no requester of that column that was
  not granted a column to its left (work conservation);
* ``o_gnt_valid[g]`` is set exactly when column ``g`` grants, and
  ``o_gnt_idx[g]`` is the granted row;
* a granted request that writes a cell or ends a packet was allowed by
  ``i_cell_ok`` or ``i_last_ok``.

Grant bound
~~~~~~~~~~~

A requester that requests every column in every cycle is granted within
``ceil(NUM_REQ / NUM_GNT)`` cycles, which is 8 cycles at 16 requesters and
2 columns. If such a requester loses a cycle, every column was taken by a
row ahead of it in priority order, so at least ``NUM_GNT`` distinct rows lie
between the first-priority row and the requester. The priority register then
moves past all of them, and the distance from the first-priority row to the
requester falls by at least ``NUM_GNT``. The distance starts at no more than
``NUM_REQ - 1``, and a requester with fewer than ``NUM_GNT`` rows ahead of
it cannot lose. The bound is tight, because a requester at distance
``NUM_REQ - 1`` whose predecessors each request one column waits exactly
``ceil(NUM_REQ / NUM_GNT) - 1`` cycles.

The module counts the lost cycles of each requester (``wait_r``) and
asserts that the count stays below the bound, together with the distance
argument above as an invariant. Requests from other rows are unconstrained.

tn_fl
-----

tn_fl holds one free list per bank. A list is a FIFO of row numbers in a
``tn_ram_1r1w`` of ``NUM_CELLS / 16`` words with two rows per word, and
each bank is one ``tn_fl_bank``. Every list is followed by a pointer cache
of six rows in flops, from which cells are handed out. The module supports
every power of two from 32 cells up.

Frees
~~~~~

Both free lanes are taken in every cycle, whatever their banks. The rows of
one bank are queued behind a one-entry hold register and written with the
write mask. When the tail is even, up to two rows fill the tail word. When
the tail is odd, one row goes into the high half and the next is held,
because it belongs to the following word. The held row leaves the tail
even, so at most three rows are ever pending and one write per cycle
always suffices. A cell freed into an empty list can be offered again four
cycles after its free, or five when it was held. Either takes one cycle more
when another row of the bank is freed in the cycle after.

A free that would take a bank above ``NUM_ROWS`` free cells is dropped
before it reaches the bank, because it can only be a second free of a cell
that is already free. Every bank registers two flags beside its count, full
and one short of full, and both lanes are checked against them, so the
second of two frees into a bank one cell short of full is dropped as well.
The free count then follows the kept frees only.

Prefetch pipeline
~~~~~~~~~~~~~~~~~

.. list-table:: Prefetch of one bank
   :header-rows: 1

   * - Cycle
     - Step
   * - *t*
     - read issued when the list holds rows and the cache, with the rows in
       flight, has room for a whole word
   * - *t+1*
     - RAM output (``o_rdata``), registered in ``fetch_word_r``
   * - *t+2*
     - ``fetch_word_r`` written into the cache
   * - *t+3*
     - rows offered from the cache head

A read returns two rows when the head is even and the list holds at least
two, and one row otherwise. The cache sustains one allocation per cycle
from a single bank.

A read is held back for one cycle when it addresses the word being written,
because the RAM does not define the word it returns then. This happens only
when the list holds one row at an odd tail and the next row of the bank is
written into the high half of the same word. An assertion checks that the
RAM is never read and written at one address in the same cycle.

Allocation
~~~~~~~~~~

The offer of a cycle is picked in the cycle before and held in ``offer_r``,
one bank per lane, so ``o_alloc_ok`` and ``o_alloc_cell`` are formed from
flops only. The cell offered is the current head of the bank in
``offer_r``. A bank is picked for cycle *t+1* in cycle *t* when
``o_init_done`` is set, its bit in ``i_bank_free_next`` is set, and its cache
will still hold a row in *t+1*. For a bank offered in *t* the last condition
assumes that the offer is taken, so the pick does not depend on
``i_alloc_take``. Lane 0 is given the eligible bank with the most free cells,
and lane 1 the next one. The order is registered from the previous cycle's
per-bank counts, with ties going to the lower bank. With no eligible bank
``o_alloc_ok`` is zero, and with one eligible bank only lane 0 is offered.
``i_alloc_take[g]`` pops the bank offered on lane ``g``.

Allocations are also promised a cycle ahead on ``o_alloc_sure``, for
tn_arb, which grants a take in one cycle that pops in the next. Each bank
reports whether its cache will hold at least two rows in the next cycle,
counting the word fetched into it then and this cycle's pop. Such a bank
keeps a head even when it is popped in the next cycle, so it is eligible for
the pick of that cycle unless it is read. ``i_bank_free_next`` has at most
two bits clear, because tn_buf grants two reads per cycle. Three such banks
therefore promise lane 0 (``o_alloc_sure[0]``) and four promise both lanes.
The promise is registered. It does not depend on the takes of the cycle in
which it is presented, so it holds whatever the arbiter grants then.

The promise leaves cells unused when fewer than three banks hold two rows
each. They are offered again once frees bring a third bank to two rows.
``test_fl.py`` (``promised_takes``) drains the pool with promised takes only
and leaves 10 cells never promised at 32 cells, 9 at 4,096 and 12 at 32,768.
While more than a quarter of the cells (and at least 64) were free, both
lanes were promised in every cycle but one (1,975 of 1,976 cycles at 4,096
cells, 15,814 of 15,815 at 32,768).

``i_bank_free_next`` comes from ``tn_buf`` (``o_wr_bank_free_next``) and is
the set of banks that no read uses in the next cycle, which ``tn_buf``
registers as ``o_wr_bank_free``. ``tn_fl`` uses ``i_bank_free`` only in an
assertion that every offered cell lies in a free bank, which checks this
relation in every test that contains both units.

The pick register removes the bank choice from the path from the grant to
the pop. It starts a path from the read grant of ``tn_buf`` through the bank
choice into ``offer_r``.

``o_free_count`` is registered. It is reset to ``NUM_CELLS`` and follows
every kept free and every take of an offered cell, one cycle later.

Detected errors
~~~~~~~~~~~~~~~

``o_error`` is a register, set for one cycle after a cycle with either of
these events and carried to ``ERR_FL`` in tn_csr:

* a free dropped because its bank would overflow;
* a take (``i_alloc_take[g]``) on a lane without an offer, which would
  underflow a list.

The block keeps running in both cases. The dropped free and the take without
an offer change neither the lists nor the free count, so every free cell is
still offered exactly once. The taker of a lane without an offer receives no
cell, and what it writes with the cell number it holds is not tracked.

Initialization
~~~~~~~~~~~~~~

After reset every bank writes one word per cycle, rows ``2w`` and
``2w + 1`` into word ``w``, all banks in parallel. The word counter is a
``tn_init_sweep``, the module that also clears the tables of tn_mcr.
``o_init_done`` is set ``NUM_CELLS / 16`` cycles after the first cycle with
``i_rst_n`` high and stays set. Prefetch starts when the sweep ends, so the
first cells are offered three cycles later. No cell is offered and no free is expected
before ``o_init_done``.

Verification
------------

The cocotb testbenches run each unit against a Python model.
``test_arb.py`` compares every grant with a model of the board and checks
the decision rules and the grant bound under random, full-load and
adversarial requests at 16 by 2, 4 by 2 and 7 by 3, with registered grants,
random qualifying inputs and a check that no row is granted in two
consecutive cycles. ``test_arb_comb`` runs the same testcases at 16 by 2
with combinational grants, as tn_sch uses them.
``test_fl.py`` runs at full rate at 32, 64, 4,096 and 32,768 cells. It checks
the init time, that no cell is offered twice, that every cell comes back,
the exact free count, one allocation per cycle with a single free bank,
two frees per cycle into one bank, reuse of freed cells in nearly
empty lists, and that the ownership checker counts an injected double free.
In every cycle after a promise on ``o_alloc_sure`` with at most two busy
banks, it checks that the promised lanes are offered, and
``promised_takes`` takes only promised lanes.
It checks ``o_error`` in every cycle. The test ``free_into_full_bank`` frees
a cell into a full bank and frees one allocated cell on both lanes, and
expects one error pulse in the cycle after each, an unchanged free count,
and every cell offered exactly once afterwards.

The proofs are unbounded. They use k-induction in SymbiYosys (smtbmc), with
the default depth for tn_arb and a depth of 2 with bitwuzla for tn_fl.

.. list-table:: Proofs
   :header-rows: 1

   * - Proof
     - Size
     - Property
   * - ``tn_arb_n4.sby``
     - 4 requesters, 2 columns, registered grants
     - grant bound and decision rules
   * - ``tn_arb_n16.sby``
     - 16 requesters, 2 columns, registered grants
     - grant bound and decision rules
   * - ``tn_fl.sby``
     - 64 cells
     - no cell is allocated twice before it is freed, and a promised lane is
       offered in the next cycle

The arbiter proofs leave every request and qualifying input free. The
free-list proof watches one symbolic cell (``i_watch``). The
environment takes only offered cells, frees the watched cell only while it
is allocated, frees no more cells to a bank than it has taken from it, and
presents as ``i_bank_free`` the value of ``i_bank_free_next`` from the cycle
before.
The wrapper counts the copies of the watched row in the list window of the
RAM, the hold register, the read and fetch stages and the cache, and
asserts that these copies plus the allocated flag always number exactly
one. Because the pick is registered, the induction also needs two facts
that the wrapper asserts: the bank order ``before_r`` is a strict total
order, and every bank in ``offer_r`` was set in ``i_bank_free_next`` in the
cycle before. The promise is asserted in ``tn_fl`` for the cycles after
``i_bank_free_next`` had at most two bits clear, together with the invariant
that a promise stands on three (or four) banks whose cache and fetched word
hold two rows. The same wrapper is the toplevel of ``test_fl.py``, so its
assertion also runs in Verilator. ``tn_fl_bank`` adds, under ``FORMAL``
only, that its full flags agree with its count. Simulation leaves this out,
because a top-level test writes ``full_r`` to raise ``ERR_FL``.

Commands, from the repository root::

   pytest -x dv/unit/test_arb.py dv/unit/test_fl.py
   sby -f -d build/arbfl/tn_arb_n4 dv/formal/tn_arb_n4.sby
   sby -f -d build/arbfl/tn_arb_n16 dv/formal/tn_arb_n16.sby
   sby -f -d build/arbfl/tn_fl dv/formal/tn_fl.sby

Cell ownership checker
----------------------

``dv/check/tn_cell_owner_check.sv`` keeps one bit per cell, set while the
cell is allocated, and follows the allocation and free ports of ``tn_fl``.
Every cell counts as free after reset. An allocation is a lane with both
``o_alloc_ok`` and ``i_alloc_take`` set. The checker fails the simulation
in these cases:

* a lane allocates a cell that is already allocated, or both lanes
  allocate one cell;
* a lane frees a cell that is free, or both lanes free one cell;
* a cell index is at or above ``NUM_CELLS``.

The file also holds the ``bind`` statement that places the checker in every
``tn_fl`` instance as ``u_cell_owner``. ``dv/tn_runner.py`` adds the file to
every build whose sources include ``tn_fl.sv``, which covers ``test_fl.py``
and every top-level test. The checker is not in ``rtl/tn_top.f`` and is not
synthesized.

A testbench that injects a fault on purpose clears ``stop_on_error`` and
reads the counts ``double_frees`` and ``double_allocs`` instead. The test
``owner_check_catches_double_free`` of ``test_fl.py`` frees one cell twice
and then takes every offered cell. It expects one counted double free, the
cell offered twice, and one counted double allocation. Enabled, the same
fault stops the simulation at the second free.

Limits
------

tn_fl detects a double free only when the bank would overflow. A cell
freed twice into a bank with room is queued twice and will be offered twice.
The ownership checker catches this in simulation only.
