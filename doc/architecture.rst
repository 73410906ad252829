Warpath-PTR microarchitecture
=============================

The gate is one pipeline in one clock domain. Sixteen ingress ports feed an
arbiter and a sequencer that issue at most one transaction per cycle. Every
transaction then walks the same fixed sequence of stages, whatever its type
and outcome, and no stage after the sequencer ever stalls. Every piece of
state that a decision depends on is changed in one place, the decision stage
D, so the pipeline behaves like the serial machine of the specification.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 25 20 55

   * - Unit
     - Folder
     - Job
   * - Ingress, arbiter, sequencer
     - ``rtl/ingress``
     - Record assembly and malformed detection per port, response-slot
       credits, arbitration, sequence number, stamps, bank bit, hashes,
       init counter
   * - Live-order table
     - ``rtl/order``
     - Client-ID index, order storage, free list, session lists, stage E,
       young-order matches, order flags
   * - Instrument table
     - ``rtl/instrument``
     - Banked attributes and tick tables, M9 on load, reference prices
   * - Account hierarchy
     - ``rtl/account``
     - Banked account, group and firm limits, kill bits
   * - Position and exposure store
     - ``rtl/position``
     - Two-choice hash of positions, level open notional, limit checks
   * - Arithmetic checks
     - ``rtl/arith``
     - Notional trees, overflow, lot, tick, collar, staleness, order limits
   * - Rate limiter
     - ``rtl/rate``
     - Session and account buckets
   * - Decision
     - ``rtl/decision``
     - Vote selection, reason priority, kill, links, gate closed
   * - Egress
     - ``rtl/egress``
     - Venue and response queues, credits, record formatting
   * - Shadow banks
     - ``rtl/bank``
     - AXI4 bulk-load slave, commit and drain
   * - Audit logger
     - ``rtl/audit``
     - Ring claims, fail-closed, record buffer, AXI4 512-bit master
   * - Control registers
     - ``rtl/csr``
     - AXI4-Lite slave, registers, interrupt, exposure query
   * - Mass cancel
     - ``rtl/mass_cancel``
     - Disconnect and ``MASS_CANCEL`` requests, walks over the session
       lists, steps to the arbiter

Shared pieces sit in ``rtl/common``: the package ``wptr_pkg`` (record
layouts, reasons, unit interface types and stage numbers), RAM wrappers,
FIFO, skid buffer, round-robin arbiter, reset synchronizer and the CRC-32C
hash. The PDK macro models used in simulation sit in ``rtl/macros``. Every
unit has checker modules bound to it that hold its concurrent assertions.

The top holds every valid and ready output low while the reset is asserted.
The gating takes a second release flop of the reset synchronizer
(``ports_enable``), which drives nothing else, so that the output paths do
not start on the reset tree. That flop loads through an enable, which keeps
synthesis from merging it with the release flop.

Pipeline
--------

Stage *n* is the *n*-th cycle after a transaction's sequencing cycle. A
signal named ``..._sN`` belongs to the transaction in stage *N*.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Work
   * - -2
     - Last ingress beat captured in the port's record queue
   * - -1
     - Arbitration
   * - 0
     - Sequence number, stamps, decode, hash, ring claim
   * - 1 to 3
     - First reads: index buckets, instrument, account, reference, index
       compare at 3
   * - 3 to 6
     - Order storage (slot from the handle or the index compare), tick table
       and the account entry's group and firm
   * - 7
     - E: report effects forwarded, order view, arithmetic operands, group
       and firm lookup for the chosen levels
   * - 8 to 19
     - Arithmetic (12 cycles), decision-state reads (position buckets, level
       sums, order flags, credits), base selection and limit headroom at 19
   * - 20
     - D-1: every stateful check for both outcomes of the transaction ahead
   * - 21
     - D: select, AND, reason, commit
   * - 22, 23
     - Effects written, record formatting, output FIFO write
   * - 24
     - First output beat (26 cycles after the last ingress beat)

Hazards without stalls
----------------------

An effect is unconditional when it does not depend on a risk decision.
Reports are unconditional. Their effects on an order's filled quantity,
acknowledged price and liveness are computed at E, where every transaction
that reads an order takes the newest value for its slot from the older
reports still between the storage read and E. That loop is one add and one
compare per cycle.

Effects that depend on a decision are committed at D: creating an order,
inserting an index key or a position entry, reserving exposure, marking an
order cancel-pending or replace-pending, storing a replace's extra reserve,
taking a rate token and taking an egress credit. Each unit that holds such
state follows one rule:

- At D-1 a transaction sees state that includes every decision made before
  that cycle, from the RAM and from a short buffer of decided writes not yet
  in the RAM.
- At D-1 it evaluates each of its checks twice, once as if the transaction in
  D commits and once as if it does not, and registers both as a ``vote_t``.
- At D the decision unit selects one vote per unit with the registered accept
  bit of the transaction ahead, ORs the reason masks and registers the accept
  bit. The units commit their effects from that registered bit.

Limit checks are written as a compare against headroom formed a stage
earlier. For a new order the headroom of a level is *L* x 10^5 - *N*, formed
in stage 19, and D-1 compares the level sum (with the candidate delta of the
transaction ahead) against it.

Same-session spacing
~~~~~~~~~~~~~~~~~~~~

The arbiter never grants one strategy port twice within three cycles, so
transactions of one session are at least three cycles apart in the pipeline.
When a transaction is in stage 19, every older transaction of its session is
in stage 22 or later and has been decided. A port carries one record every
8 beats, so the rule costs no throughput. It keeps every same-session
dependency (duplicate ID, cancel or replace behind a young order, replace
behind a replace) out of the one-cycle decision loop.

Young orders
~~~~~~~~~~~~

A cancel, replace or duplicate new order can follow its new order by three
cycles, long before that order's key is in the index RAM. The order unit keeps
the keys of every new order between the index read and the index write in a
small match window (at most one entry per three cycles per session). A
transaction matches its session and client ID against the window and against
the index RAM.

The order that a cancel or replace acts on (its base) is found like this.
If an order with the key is live at E in the index, it is the base, because
every younger new order with the same key is then rejected as a duplicate.
Otherwise the base is the one accepted new order among the window matches, if
any. All of these have been decided by stage 19, so the base is known exactly
there. A young base has no fills, so its remaining quantity is its quantity
and its current reservation is its own notional, which its own arithmetic
produced at its stage 19. The position unit keeps those notionals for the
window. For a base from the index, the second notional tree of the
arithmetic unit computes N(*p*, *R*) with the order's stored M9.

For a replace, D-1 then compares the level sum against *L* x 10^5 - N'(*p'*,
*R'*) + N(*p*, *R*), which is one carry-save step and one compare, and
separately whether N'(*p'*, *R'*) exceeds N(*p*, *R*).

Reports that end an order release its extra reserve, which a replace ahead
may have set at D. The order unit gives the position unit the report's
deltas for both outcomes of the transaction ahead, with every older decision
already applied.

Reports naming young orders
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A report names an order only if that order's new order was sequenced at
least 24 cycles earlier. The order unit keeps the slots allocated in the last
24 cycles in a small window and treats a report naming one of them as stale.
A working venue never meets this case.

Order reads and what they see
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every RAM of the order unit takes its inputs through the wrapper's input
register, so its read data comes one cycle later than the read latency
alone would give. The reads are placed so that every result keeps its stage:

- The index keys and lookup valid bits are read at stage 1 with a read
  latency of 1, so the ways arrive at stage 3. The compare is not
  registered, and its slot goes straight to the storage RAMs.
- The creation and state words are presented at stage 3 with a read latency
  of 2, so they arrive in time for E (stage 7).
- The free-list stack takes a read latency of 1, so a stack read arrives two
  cycles after it is presented.
- The update valid bits are presented at stage 18 and arrive at stage 20.

A read sees the writes presented in earlier cycles. The storage read at
stage 3 therefore sees the commits of transactions 20 or more ahead, while
E must see every transaction 19 or more ahead. Two rules close the gap:

- Reports 1 to 19 ahead are forwarded at E.
- A cancel or replace committed 19 ahead is taken from the history line. It
  sets the pending flags, and a replace also gives the pending price, total
  and extra reserve. A new order 19 ahead needs nothing, because a report
  naming it is younger than 24 cycles and stale, and the index cannot yet
  return its key.

D-1 scans the history from 2 to 18 ahead on top of the state at E. The
update read at stage 18 sees the valid-bit writes of transactions 5 or more
ahead. Stage 20 merges the writes of the transactions 4, 3 and 2 ahead,
oldest first, and the one ahead is covered by its two outcomes.

The order unit carries a transaction in ``order_track_t`` up to E and in
the narrower ``order_late_t`` from E to commit, which drops the index
results, the creation fields other than the index location, side and
session, and every view field but the report end and the base handle. The full view has its own stage-7 register for the decision
unit. Up to stage 22 the young-order window and the forward window are read
from the track registers of the same transaction, so only their older
entries have registers of their own. Only valid bits and control state are
reset:

- a track stage loads its data when a valid transaction enters it,
- a young-window entry when its new-order bit is set,
- a forward entry with its valid bit,
- a history entry when the commit created an order or set a flag.

Every reader qualifies the data with these bits, so an empty stage may hold
stale data. The stage-7 view and the stage-21 vote pass it on, and the
decision unit qualifies both with its own stage valid.

Position store
~~~~~~~~~~~~~~

The position ways, valid words and level sums are read once per transaction
and written once per commit. The wrappers register their inputs, so the
address is presented at stage 15, the RAM sees it at 16 and the data is
registered at 18, where the key is matched over both candidate buckets. The
commit is written from stage 23 so that every RAM input comes from a flop.

A read presented in cycle c sees the writes presented before c. When a
transaction presents its read at stage 15, the eight transactions ahead of it
are in stages 16 to 23, and none of their writes is in the RAM yet. Their
decided views are merged into the view one at a time, oldest first. A merge
takes the entry when the key matches, a valid word when its word address
matches, and each level sum when its account, group or firm matches.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Transaction ahead by
     - Its view comes from
     - Merged at stage
   * - 1
     - Stage 22
     - 21
   * - 2
     - Stage 22
     - 20
   * - 3
     - Stage 22
     - 19
   * - 4
     - Stage 22
     - 18
   * - 5 to 8
     - Hold registers, stages 23 to 26
     - 18
   * - 9 or more
     - RAM read
     - Not merged

The view at stage 22 is the transaction's update when it commits (a report,
or a check whose accept is set) and its unchanged view when it does not.

Stages 20 and 21 do not wait for that choice. The merge of stage 22, the
vote and the update are each formed twice, once from the update of the
transaction in stage 22 and once from its unchanged view, and the registered
accept only selects which vote is registered and which view and update move
on to stage 22. The one-cycle loop at stage 21 therefore runs from the stage 22
registers through the merge, the level sum clamps and the entry update, and
the accept drives only the final multiplexers.

Stage 19 selects the base notional of a replace (the young history entry or
notional B) and registers it with notional B and the report mode. The replace
difference, its compare, the clamp of the extra notional and the report term
are formed at stage 20 from those registers, and notional A of the transaction
in stage 20 is the first entry of the young history. We moved them because
the stage 19 inputs arrive late in the cycle, which leaves too little time for
a 168-bit subtract, compare and clamp. The level and position headroom are
still formed and registered at stage 19.

Session lists
~~~~~~~~~~~~~

``wptr_order_links`` keeps a doubly linked list of the live orders of each
session, newest first. The head and the count of each session are registers,
and the next and prev words of every slot are in two 1R1W RAMs that take
their inputs through the input register. Link stage l\ *n* is *n* cycles
after an operation or a walker read is presented.

- In l0 the RAM reads are presented: the next word of the removed slot or of
  the walker's slot, and the prev word of the removed slot. A walker read is
  refused beside a remove.
- In l3 the read data arrives and is merged with the write history. The
  update presents at most one next write and one prev write to the RAMs in
  the same cycle, and registers the head and the count.
- In l4 the walker result and the remove notice leave the unit.

A write presented in cycle *c* is seen by every RAM read presented from
*c* + 1 on. The write history holds the writes of the three operations in
l4 to l6. For an operation B that follows an operation A by *d* cycles, B
finds the words that A wrote as follows.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Distance *d*
     - Source of A's write in B's l3
   * - 1 to 3
     - Write history entry *d* - 1, the youngest match winning
   * - 4
     - RAM, because A's write was presented in the cycle before B's read
       (through the wrapper's bypass on macros)
   * - 5 or more
     - RAM

Heads and counts are written at the end of A's l3 and read in B's l3, so B
sees them from *d* = 1. A walker read presented beside an insert sees
nothing of that insert. The distances are the same as when the reads were
presented in l1 and the writes in l4, so the unit's behaviour did not
change. The ``order_links`` unit test runs each directed case at distances
1 to 5.

Account rate state
~~~~~~~~~~~~~~~~~~

``wptr_rate`` keeps the session TATs in registers and the account TATs in a
1R1W RAM with the input register. The account read is presented at stage 16
and its data arrives at stage 19, where the commits that the read missed are
merged in. A slot commits its TAT at stage 22, in the cycle its accept
arrives. For slots A and B of one account, B *d* cycles behind A, B finds
A's TAT as follows.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Distance *d*
     - Source of A's TAT for B
   * - 1
     - D-1 pair logic, which evaluates B for both outcomes of A
   * - 2
     - Stage 20, from A's stage 22 when A is accepted
   * - 3
     - Stage 19, from A's commit in the same cycle
   * - 4 to 6
     - Stage 19, write buffer entry *d* - 4
   * - 7 or more
     - RAM (7 through the wrapper's bypass on macros)

With the read at stage 17 the buffer had two entries and distance 6 came
from the RAM. Session TATs take the commit in stage 22 at distance 3 and the
registers beyond. The ``rate`` unit test builds the RAM from macros and
counts same-bucket tokens at every distance from 1 to 7, failing if any
distance has fewer than 100.

State and RAMs
--------------

Every RAM is an instance of ``wptr_ram_1r1w`` or ``wptr_ram_1rw``, and the
wrapper picks its mapping from depth and width. An array of up to 4,096 bits
becomes flops. A larger one is tiled from the PDK macros: fakeram7 one-port
macros for 1RW, and register-file macros with one read and one write port for
1R1W. The wrapper takes the macro that needs the fewest tiles, then the one
that leaves the fewest unused bits. In the table, the mapping gives the macro
and the tiles of one instance as rows by columns, then the total over all
instances.

.. list-table::
   :header-rows: 1
   :widths: 17 15 17 7 7 20 17

   * - Structure
     - Unit
     - Size
     - Ports
     - Read latency
     - Mapping
     - Notes
   * - Instrument attributes
     - ``wptr_instrument``
     - 2 x 65,536 x 403
     - 1RW per bank
     - 1
     - fakeram7_2048x39, 32 x 11 = 352 each, 704
     - Host fields and M9, input register
   * - Tick bands
     - ``wptr_instrument``
     - 2 x 8 x 256 x 198
     - 1RW per RAM
     - 1
     - fakeram7_256x256, 1 each, 16
     - One RAM per band, so all bands are read at once
   * - Reference prices
     - ``wptr_instrument_reference``
     - 65,536 x 128
     - 1R1W
     - 2
     - fakeregfile_128x64, 512 x 2 = 1,024
     - Price and arrival, input register
   * - Reference valid bits
     - ``wptr_instrument_reference``
     - 2 x 4,096 x 16
     - 1R1W
     - 1
     - fakeregfile_128x64, 32 x 1 = 32 each, 64
     - Feed and pipeline copies take the same writes, input register
   * - Account entries
     - ``wptr_account``
     - 2 x 4,096 x 435
     - 1RW per bank
     - 1
     - fakeram7_2048x39, 2 x 12 = 24 each, 48
     - One array per level
   * - Group limits
     - ``wptr_account``
     - 2 x 1,024 x 232
     - 1RW per bank
     - 1
     - fakeram7_256x256, 4 x 1 = 4 each, 8
     -
   * - Firm limits
     - ``wptr_account``
     - 2 x 256 x 232
     - 1RW per bank
     - 1
     - fakeram7_256x256, 1 each, 2
     -
   * - Kill bits
     - ``wptr_account``
     - 4,096, 1,024, 256, 1
     - Flops
     -
     - Flops
     - Read at D-1
   * - Client-ID index keys
     - ``wptr_order_index``
     - 2 tables x 8 ways x 16,384 x 100
     - 1R1W
     - 1
     - fakeregfile_128x64, 128 x 2 = 256 each, 4,096
     - Session, client ID, slot and generation per way, input register
   * - Index valid bits for lookup
     - ``wptr_order_index``
     - 2 x 2,048 x 64
     - 1R1W
     - 1
     - fakeregfile_128x64, 16 x 1 = 16 each, 32
     - Eight buckets a word, cleared by the init sweep, input register
   * - Index valid bits for update
     - ``wptr_order_index``
     - 2 x 2,048 x 64
     - 1R1W
     - 1
     - fakeregfile_128x64, 16 x 1 = 16 each, 32
     - Same writes as the lookup copy, read at stage 18, input register
   * - Order creation fields
     - ``wptr_order``
     - 131,072 x 213
     - 1R1W
     - 2
     - fakeregfile_128x64, 1,024 x 4 = 4,096
     - Written by the new order only, input register
   * - Order state
     - ``wptr_order``
     - 131,072 x 380
     - 1R1W
     - 2
     - fakeregfile_128x64, 1,024 x 6 = 6,144
     - Rewritten whole by every commit, no write mask, input register
   * - Free list
     - ``wptr_order_free``
     - 131,072 x 33
     - 1R1W
     - 1
     - fakeregfile_128x64, 1,024 x 1 = 1,024
     - Stack of slot and generation, never-used slots from a counter, input register
   * - Session links, next
     - ``wptr_order_links``
     - 131,072 x 65
     - 1R1W
     - 2
     - fakeregfile_128x64, 1,024 x 2 = 2,048
     - Updated after D, input register
   * - Session links, prev
     - ``wptr_order_links``
     - 131,072 x 33
     - 1R1W
     - 2
     - fakeregfile_128x64, 1,024 x 1 = 1,024
     - Updated after D, input register
   * - Disconnect flags
     - ``wptr_mass_cancel_flags``
     - 2 x 4,096 x 1
     - Flops
     -
     - Flops (8,192 bits)
     - Reset, written from ``bank_load_write``
   * - Position ways
     - ``wptr_position_store``
     - 2 choices x 4 ways x 32,768 x 220
     - 1R1W
     - 2
     - fakeregfile_128x64, 256 x 4 = 1,024 each, 8,192
     - Key and amounts per way, input register
   * - Position valid bits
     - ``wptr_position_store``
     - 2 x 2,048 x 64
     - 1R1W
     - 2
     - fakeregfile_128x64, 16 x 1 = 16 each, 32
     - Sixteen buckets a word, cleared by the init sweep, input register
   * - Account open notional
     - ``wptr_position_store``
     - 4,096 x 128
     - 1R1W
     - 2
     - fakeregfile_128x64, 32 x 2 = 64
     - Zeroed by the init sweep, input register
   * - Group open notional
     - ``wptr_position_store``
     - 1,024 x 128
     - 1R1W
     - 2
     - fakeregfile_128x64, 8 x 2 = 16
     - Zeroed by the init sweep, input register
   * - Firm open notional
     - ``wptr_position_store``
     - 256 x 128
     - 1R1W
     - 2
     - fakeregfile_128x64, 2 x 2 = 4
     - Zeroed by the init sweep, input register
   * - Account rate state
     - ``wptr_rate``
     - 4,096 x 64
     - 1R1W
     - 2
     - fakeregfile_128x64, 32 x 1 = 32
     - Zeroed by the init sweep, input register
   * - Decision payload ring
     - ``wptr_decision``
     - 32 x 456
     - 1R1W
     - 1
     - fakeregfile_64x64, 1 x 8 = 8
     - Written at stage 1, read for stage 22
   * - Decision order-field ring
     - ``wptr_decision``
     - 16 x 99
     - 1R1W
     - 1
     - Flops (1,584 bits)
     - Written at E, read for stage 22
   * - Venue queues
     - ``wptr_egress_queue``
     - 256 x 379
     - 1R1W
     - 1
     - fakeregfile_128x64, 2 x 6 = 12
     - One store for the eight venues, read in turn, behind two output
       registers per port
   * - Response queues
     - ``wptr_egress_queue``
     - 64 x 272
     - 1R1W
     - 1
     - fakeregfile_64x64, 1 x 5 = 5
     - One store for the eight strategy ports, read in turn, behind two
       output registers per port
   * - Audit record buffer
     - ``wptr_audit_writer``
     - 64 x 256
     - 1R1W
     - 1
     - fakeregfile_64x64, 1 x 4 = 4
     - Store of ``wptr_fifo``
   * - Audit burst queue
     - ``wptr_audit_writer``
     - 16 x 6
     - 1R1W
     - 1
     - Flops (96 bits)
     - Store of ``wptr_fifo``
   * - Total
     -
     -
     -
     -
     - 27,936 fakeregfile_128x64, 752 fakeram7_2048x39, 17 fakeregfile_64x64,
       26 fakeram7_256x256, so 28,731 macros
     - fakeregfile_32x46 and fakeram7_128x64 are not used

These counts agree with the macro instances of ``wptr_top`` as Yosys
elaborates it. A 1R1W wrapper on macros delays each write by a cycle and
returns the pending word when a read hits it, so it adds two registers of
the RAM width. Users that never read the word being written set
``DELAYED_WRITE`` to 0 and save them, as the egress queues do.

Both wrappers take the parameter ``INPUT_REGISTER`` (default 0). When it is
1, every input of the wrapper is registered once before it reaches the array,
and the wrapper behaves exactly as the same wrapper with ``INPUT_REGISTER`` 0
whose inputs were all delayed by one clock cycle. The rules are the same for
the flop and the macro mappings:

- Read data for a read presented in cycle c is on ``read_data`` in cycle
  c + ``READ_LATENCY`` + 1, and it holds until the next read completes, as
  without the option. After a 1RW write, ``read_data`` is not valid until the
  next read completes.
- A write presented in cycle c is seen by every read presented in cycle c + 1
  or later. In the 1R1W wrapper, a read presented in the same cycle as a
  write to the same word returns the old word (with ``DELAYED_WRITE`` 0 the
  caller must never do this).
- The registers have no reset and load every cycle. In the first two cycles
  after power-up they may issue random accesses, which only touch contents
  that are undefined anyway.

On macros the registers are copies, so that no register or gate drives more
than about 16 macro pins. The address and enables are copied once per group
of macro rows holding at most 16 tiles, and the write data once per 16 rows,
so a caller net drives one flop per group (64 for the reference prices). The
row select of the read data is copied once per 16 bits of data. Copies carry
the ``keep`` attribute so that synthesis does not merge them. A 1R1W wrapper
with ``DELAYED_WRITE`` registers the write once and feeds the copies of its
pending register from there.

Arrays whose every entry is compared or read in the same cycle
stay in flops and are not RAMs: the young-order window, the track and history
lines of ``wptr_order``, and the 24 young-order notionals (166 bits each,
3,984 bits) of ``wptr_position_headroom``.

Banked tables are read by the pipeline in the active bank and written by the
loader in the shadow bank, so one port per bank is enough. After a commit the
loader waits until the last transaction of the old bank has left stage 10.

Init
~~~~

``wptr_init`` holds ``init_active`` for 4,096 cycles after reset release and
counts ``init_address``. Units clear their valid-bit RAMs and level sums one
word per cycle during that time. No port is ready until it ends.

Sequence points
~~~~~~~~~~~~~~~

Events that act at D (kill, links, gate open, credit returns) are registered
once and read by D-1 in the next cycle, so a decision two cycles after the
event sees it. Events that act at sequencing (ring consumer, fail-closed
clear, commit, epoch, rate configuration) are registered and used from the
transaction sequenced two cycles later. Feed updates are written into the
reference RAM with a bypass so that exactly the transactions sequenced two
cycles or more after the update see it.

Unit interfaces
---------------

The interface types are declared in ``wptr_pkg``.

.. list-table::
   :header-rows: 1
   :widths: 35 15 50

   * - Signal
     - Stage
     - Content
   * - ``sequencer_*_txn_s1``
     - 1
     - ``txn_t``, the decoded transaction with stamps and hashes
   * - ``instrument_decision_attr_s7`` and ``_ticks_s7``, ``_reference_s7``
     - 7
     - Instrument attributes, tick table, reference price
   * - ``account_decision_attr_s7``
     - 7
     - Account entry
   * - ``decision_account_level_select_s7``
     - 7
     - Group and firm to look up (account entry's, or the order's stored)
   * - ``account_decision_group_limits_s10``, ``_firm_limits_s10``
     - 10
     - Group and firm limits
   * - ``decision_arith_operands_s7``
     - 7
     - ``arith_in_t``
   * - ``arith_decision_result_s19``
     - 19
     - ``arith_out_t``, notionals and order-check reasons
   * - ``*_decision_vote_s21``
     - 21
     - ``vote_t`` of a stateful unit
   * - ``account_decision_kill_s21``
     - 21
     - Kill bit of the transaction's levels
   * - ``decision_*_accept_s22``
     - 22
     - Registered accept of the transaction in stage 22
   * - ``decision_*_decided_s22``
     - 22
     - ``decided_t`` for egress and audit
   * - ``decision_egress_credit_s20``
     - 20
     - ``credit_request_t``

Flow control
------------

- Ingress. A strategy port accepts a first beat only when a response slot is
  free, so a reject can always be returned. Each port queues two complete
  records for the arbiter.
- Venue egress. Each venue has a FIFO of 32 records and a credit counter. An
  order or replace needs more than 4 free credits and a cancel at least one.
- Audit. The sequencer issues a transaction only with a free entry in the
  audit buffer. Ring space is claimed at sequencing and a full ring drops the
  record and fails the gate closed, so a host that stops reading never stalls
  the pipeline.
- Kill and links act at D. Cancels are never blocked.

Mass cancel
-----------

``wptr_mass_cancel`` sits in ``rtl/mass_cancel`` and reads the session lists
of ``wptr_order_links``. It turns disconnects, cancel rejects of disconnected
sessions and ``MASS_CANCEL`` commands into requests, walks one request at a
time over its session's list, and hands steps to the arbiter. It never writes
order state. Steps are decided in the pipeline like strategy cancels, so the
unit only has to pick orders and keep each step's credit safe.

In ``wptr_top`` the unit takes its requests from the link inputs and the
register file, and its views of the pipeline from the arbiter's stage-0
register, the sequencer, the egress credits, a fourth copy of the decided
record and the bulk-load writes. It has no port of its own on the gate.

List word
~~~~~~~~~

The walk needs the venue and account of an order before it asks for a step,
and the remove of an order must be able to rewrite its newer neighbour's word
without a write mask. The session lists therefore keep these words.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Store
     - Content
   * - Next memory, per slot
     - Generation of the slot's own order, then the link to the next older
       order: end flag, slot, generation, venue, account (65 bits)
   * - Prev memory, per slot
     - Slot and generation of the next newer order (33 bits)
   * - Head, per session
     - Link to the newest order, same layout as a next link

An insert writes the new slot's next word with its own generation and the
old head link, and points the old head's prev word at the new slot. A remove
writes the newer neighbour's next word from two reads of the removed slot,
the neighbour's slot and generation from its prev word and the link from its
next word, and points the older neighbour's prev word at the newer one.
Removing the newest order rewrites the head instead. Nothing is written at
the removed slot. Inserts never read the next memory, so a walker read shares
its read port with every list operation except a remove. Every remove is also
sent to the walker in stage l4 with the removed order's own link.

State
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - State
     - Content
   * - Capture line
     - Six stages of new requests per place, so the boundary is loaded from
       the head registers in cycle *c* + 6
   * - Places
     - Per place a valid bit (set when the boundary is loaded), the boundary
       link, the venue set, a retry flag and a merged flag
   * - Host command
     - In-progress bit, account filter and account
   * - Search pointer
     - Place of the last walk
   * - Walk
     - Active bit, place, retry set, end-of-list flag, count of granted
       steps not yet past stage 22
   * - Visit
     - The order being handled (its link), its next link once known, step
       done, read pending and in flight, read age, short-credit count
   * - Cancel counts
     - Per venue, strategy cancels and steps in stages 1 to 21, kept as a
       21-deep line behind the arbiter's stage-0 register and a counter per
       venue, plus the stage-0 transaction itself
   * - Disconnect flags
     - ``cancel_on_disconnect`` of every account in both banks, 2 x 4,096
       flops written from ``bank_load_write``

Every removal that the list reports is applied in the same cycle to the
boundary of every place, to the visit's next link, and to the visit itself
while its next link is not known yet. The visit then takes the removed
order's link as its next link and ignores its read. No link the unit holds
can name a freed slot, so the own generation in a read result is only
checked by an assertion.

Interfaces
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 42 8 50

   * - Signal
     - Dir
     - Content
   * - ``strategy_link_up``
     - in
     - Link bits, registered once. A fall raises a disconnect request
   * - ``csr_mass_cancel_request``, ``csr_mass_cancel_command``
     - in
     - Accepted ``MASS_CANCEL`` write, in its handshake cycle
   * - ``mass_cancel_csr_ready``
     - out
     - Low while a host command is in progress
   * - ``mass_cancel_csr_busy``, ``mass_cancel_csr_done``
     - out
     - Status bit, and a pulse in the cycle *e* after which busy falls
   * - ``mass_cancel_arbiter_request``, ``_session``, ``_slot``,
       ``_generation``, ``_venue``
     - out
     - Step of the visit. The venue goes into the step record's header for
       the cancel counts
   * - ``arbiter_mass_cancel_grant``
     - in
     - Step granted, sequenced in the next cycle
   * - ``mass_cancel_arbiter_hold``
     - out
     - No report grant in this cycle
   * - ``arbiter_sequencer_valid_s0``, ``_source_s0``, ``_header_s0``
     - in
     - Transaction in stage 0 (record bits [63:0]), for the cancel counts
   * - ``sequencer_mass_cancel_bank``
     - in
     - Bank of a transaction sequenced in the next cycle
   * - ``egress_mass_cancel_credit_free``
     - in
     - Free credits per venue after the take in stage 22
   * - ``decision_mass_cancel_decided_s22``
     - in
     - ``decided_t``, for applied cancel rejects (with the order's session in
       ``order_session``) and for the unit's own steps leaving stage 22
   * - ``bank_load_write``
     - in
     - Account entries written to the shadow bank
   * - ``walker_links_read_l0``
     - out
     - Read of one slot's next word
   * - ``links_walker_read_ready``
     - in
     - The read is taken, because the list operation of this cycle is not a
       remove
   * - ``links_walker_result_l4``
     - in
     - Own generation and next link of the slot read
   * - ``links_walker_head``
     - in
     - Head link of every session, as registered after stage l3
   * - ``links_walker_remove_l4``
     - in
     - Slot, generation and own link of every removed order

The arbiter keeps the step run count next to the report run count and takes
``ARB_STEP_RUN`` from the register file. ``wptr_egress_credit``
subtracts the take in stage 22 from each venue's free count once, and uses
the result both for its venue-busy vote and as the free count that
``wptr_egress`` passes to the walker. The ``CREDIT_STEP`` kind already takes the credit at D
without a venue-busy vote.

Cycle budget
~~~~~~~~~~~~

A visit starts in the cycle after its link is known. In that first cycle the
read of the order's next word is presented, and a step is requested if the
order is to be stepped and its venue's credit allows. When the read is taken
at once, the next link arrives four cycles later, and the next visit starts
in the cycle after, so a walk visits one order every 5 cycles while steps are
granted within 4 cycles of their request. A read that waits for a free port
or a step that waits for its grant or its credit only delays the next visit.
An order is left at the latest in its 24th cycle of short credit, and a read
is taken within 32 cycles, so every visit ends within a bounded time once its
step is granted.

The first order of a walk is its boundary, which is already a link, so a
disconnect in cycle *c* can have its first step requested in *c* + 8,
sequenced in *c* + 9, and its venue record on the port in *c* + 33 when
nothing else competes. A list of 131,072 orders takes at least 655,360 cycles
(1.7 ms) per walk. On one venue, the reservation lets at most 4 steps be in
stages 0 to 21, about 4 steps in 23 cycles, and the port drains one record
every 8 cycles, so 131,072 orders on a single venue take at least 1,048,576
cycles (2.7 ms). A held cycle costs one report grant at most once per read,
and needs removes in stage 22 in 8 cycles running.

Steps do not follow the same-session spacing. They name orders by handle,
as reports do, never a young one, and the order flags resolve a step next to
a cancel or replace of its order like any two transactions on one order.
