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

Decision rules
~~~~~~~~~~~~~~

The following hold in every cycle and are checked by assertions in the
module and by the testbench:

* a column grants at most one row, and only a row that requests it;
* a row wins at most one column;
* a column that grants nothing leaves no requester of that column that was
  not granted a column to its left (work conservation);
* ``o_gnt_valid[g]`` is set exactly when column ``g`` grants, and
  ``o_gnt_idx[g]`` is the granted row.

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
cycles after its free, or five when it was held.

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

Allocation
~~~~~~~~~~

A bank is eligible when ``o_init_done`` is set, its bit in ``i_bank_free``
is set and its cache is not empty. Lane 0 is offered the head of the
eligible bank with the most free cells, and lane 1 that of the next one.
The order is registered from the previous cycle's per-bank counts, with
ties going to the lower bank, so ``o_alloc_ok`` and ``o_alloc_cell`` depend
only on flops and ``i_bank_free``. When no bank is eligible
``o_alloc_ok`` is zero for that cycle, and with one eligible bank only lane
0 is offered. ``i_alloc_take[g]`` pops the bank offered on lane ``g``.

``o_free_count`` is registered. It is reset to ``NUM_CELLS`` and follows
every free and take exactly, one cycle later.

Initialization
~~~~~~~~~~~~~~

After reset every bank writes one word per cycle, rows ``2w`` and
``2w + 1`` into word ``w``, all banks in parallel. ``o_init_done`` is set
``NUM_CELLS / 16`` cycles after the first cycle with ``i_rst_n`` high and
stays set. Prefetch starts when the sweep ends, so the first cells are
offered three cycles later. No cell is offered and no free is expected
before ``o_init_done``.

Verification
------------

The cocotb testbenches run each unit against a Python model.
``test_arb.py`` compares every grant with a model of the board and checks
the decision rules and the grant bound under random, full-load and
adversarial requests at 16 by 2, 4 by 2 and 7 by 3.
``test_fl.py`` runs at full rate at 32, 64, 4,096 and 32,768 cells. It checks
the init time, that no cell is offered twice, that every cell comes back,
the exact free count, one allocation per cycle with a single free bank,
two frees per cycle into one bank, reuse of freed cells in nearly
empty lists, and that the ownership checker counts an injected double free.

The proofs are unbounded. They use k-induction in SymbiYosys (smtbmc), with
the default depth for tn_arb and a depth of 2 with bitwuzla for tn_fl.

.. list-table:: Proofs
   :header-rows: 1

   * - Proof
     - Size
     - Property
   * - ``tn_arb_n4.sby``
     - 4 requesters, 2 columns
     - grant bound and decision rules
   * - ``tn_arb_n16.sby``
     - 16 requesters, 2 columns
     - grant bound and decision rules
   * - ``tn_fl.sby``
     - 64 cells
     - no cell is allocated twice before it is freed

The free-list proof watches one symbolic cell (``i_watch``). The
environment takes only offered cells, frees the watched cell only while it
is allocated, and frees no more cells to a bank than it has taken from it.
The wrapper counts the copies of the watched row in the list window of the
RAM, the hold register, the read and fetch stages and the cache, and
asserts that these copies plus the allocated flag always number exactly
one. The same wrapper is the toplevel of ``test_fl.py``, so its assertion
also runs in Verilator.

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

tn_fl itself does not detect a double free. A cell freed twice is queued
twice and will be offered twice. The ownership checker catches this in
simulation only, and the per-bank count assertions of ``tn_fl`` fire only
when a list overflows.
