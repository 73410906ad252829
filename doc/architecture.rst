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
     - Venue and response FIFOs, credits, record formatting
   * - Shadow banks
     - ``rtl/bank``
     - AXI4 bulk-load slave, commit and drain
   * - Audit logger
     - ``rtl/audit``
     - Ring claims, fail-closed, record buffer, AXI4 512-bit master
   * - Control registers
     - ``rtl/csr``
     - AXI4-Lite slave, registers, interrupt, exposure query

Shared pieces sit in ``rtl/common``: the package ``wptr_pkg`` (record
layouts, reasons, unit interface types and stage numbers), RAM wrappers,
FIFO, skid buffer, round-robin arbiter, reset synchronizer and the CRC-32C
hash. The PDK macro models used in simulation sit in ``rtl/macros``. Every
unit has checker modules bound to it that hold its concurrent assertions.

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
     - First reads: index buckets, instrument, account, reference, order
       storage for reports (slot from the handle)
   * - 4 to 6
     - Index compare, order storage for cancels and replaces, tick table and
       the account entry's group and firm
   * - 7
     - E: report effects forwarded, order view, arithmetic operands, group
       and firm lookup for the chosen levels
   * - 8 to 19
     - Arithmetic (12 cycles), decision-state reads (position buckets, level
       sums, order flags, credits), base selection and headroom at 19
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

State and RAMs
--------------

.. list-table::
   :header-rows: 1
   :widths: 28 22 18 32

   * - Structure
     - Size
     - Ports
     - Notes
   * - Instrument attributes
     - 2 x 65,536
     - 1RW per bank
     - Host fields and M9
   * - Tick tables
     - 2 x 256, 8 bands a word
     - 1RW per bank
     - All bands read at once
   * - Reference prices
     - 65,536
     - 1R1W
     - Valid bits in 4,096 x 16
   * - Account, group, firm limits
     - 2 x 4,096, 2 x 1,024, 2 x 256
     - 1RW per bank
     - One array per level
   * - Kill bits
     - 4,096, 1,024, 256, 1
     - Flops
     - Read at D-1
   * - Client-ID index
     - 2 x 16,384 x 8 ways
     - 1R1W per table
     - Key and slot per way
   * - Order storage
     - 131,072
     - 1R1W per writer group
     - Split by writer, no write mask
   * - Free list
     - 131,072
     - 1R1W stack
     - Never-used slots from a counter
   * - Session links
     - 131,072
     - Next and prev, 1R1W each
     - Updated after D
   * - Position store
     - 2 x 32,768 x 4 ways
     - 1R1W per table
     - Valid bits in 4,096 x 64
   * - Level open notional
     - 4,096, 1,024, 256
     - 1R1W each
     - Zeroed by the init sweep
   * - Account rate state
     - 4,096
     - 1R1W
     - Zeroed by the init sweep

RAMs are reached only through ``wptr_ram_1r1w`` and ``wptr_ram_1rw``. Arrays
of up to 4,096 bits become flops. Larger ones are tiled from the PDK macros:
one-port fakeram7 macros for 1RW, and 1R1W register-file macros for 1R1W.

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
