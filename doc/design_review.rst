Design review
=============

The plan was reviewed before design work by reviewers who had no part in it,
working concrete cases through it. A second reading of the plan added cases
R14 to R19. Rows R20 to R31 come from a review of the mass-cancel design,
which worked cases through its specification. Each row gives the failing
case, its severity, the fix now in the specification or the reason for none,
and the test or run that covers it.
Where the test does not exist yet, the row says so. For rows up to R31 the
case is in the top-level test plan (``dv/top/test_plan.rst``).

Rows R32 onward come from a review of the moved RAM reads and forwarding of
the order, position, session-list and rate units. We worked every distance
that the architecture tells apart, counting the input register of each
wrapper, and found no fault. Each of these rows gives the cases worked for
one unit and the test that covers them, with a note where the text needs a
correction that does not change the design. The moves add no stage and no
stall, so the latency stays at 26 cycles from the last ingress beat to the
first egress beat.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R1
     - A cancel, replace or duplicate new order right behind its new order
       reads the index before the new order's key is written, and is
       decided against a missing order.
     - high
     - Young-order match window. The base is the live index order, or else
       the accepted young match, known by stage 19 because transactions of
       one session are at least three cycles apart.
     - ``order`` test (follow-up behind a young new order, accepted and
       rejected); top-level ``chase_new_order``
   * - R2
     - Mass-cancel steps meet venue busy or venue down and are lost.
     - high
     - A step is granted only with a credit reserved for its venue, 4
       records of every FIFO are held for cancels, and steps go out whatever
       the link state.
     - ``mass_cancel`` unit test (venue with no credit, skip and come
       back); top-level ``mass_cancel_down`` (venue holding TREADY low with
       its FIFO full)
   * - R3
     - The mass-cancel walk follows the links of a removed or reused slot,
       or starts before the last insert is linked.
     - high
     - The walk starts after the disconnect's kill has passed the list
       pipeline, removal leaves the removed order's links alone, and steps
       carry slot and generation. Every link and boundary the walker holds
       moves on when its order is removed, so a walk never follows a freed
       slot (the generation check is kept as an assertion).
     - ``mass_cancel`` and ``order_links`` unit tests (slot freed and
       reused during a walk, inserts during a walk)
   * - R4
     - A replace is accepted, the venue fills the whole order, then rejects
       the replace. The extra reserve stays held for good.
     - high
     - Any report that ends an order releases its whole reservation,
       including a pending extra.
     - ``order`` test (replace accepted, full fill, replace reject;
       canceled and full fill behind a replace); ``model`` self-test;
       top-level ``replace_fill_reject``
   * - R5
     - 100 at 20 replaced by 300 at 10, a fill of 50 before the ack. The ack
       settles above what was held.
     - medium
     - No change. Releasing fills at a price that depends on a pending
       replace would put arithmetic behind an undecided replace. The
       increase is applied without a limit check, and the specification
       says so.
     - ``model`` self-test; top-level ``replace_ack_raise``
   * - R6
     - The client-ID index overflows below 131,072 live orders with 2 x
       32,768 buckets of 4 ways.
     - high
     - 2 x 16,384 buckets of 8 ways and the reason order index full.
     - ``order`` test (churn at full load, directed index full); top-level
       ``client_id_churn`` at 131,072 live orders (``make test-long``)
   * - R7
     - A single-choice position hash rejects too many new keys at a quarter
       load.
     - medium
     - Two candidate buckets of 4 ways, placement rule in the
       specification.
     - ``position`` test (both buckets full, release, insert);
       ``model`` self-test; top-level ``bucket_full_release``
   * - R8
     - An order in the first cycle after the init sweep meets undefined
       tables, and a pre-reset fill lands on a new order with a reused
       handle.
     - high
     - The gate leaves reset closed, gate closed outranks every
       table-driven reason, and handles carry a host-written epoch.
     - ``ingress`` and ``ingress_chain`` tests (first transfer at cycle
       4,096), ``decision`` test (gate closed), ``order`` test (old epoch);
       top-level ``reset_traffic``, ``reset_ports`` and ``old_epoch``
   * - R9
     - Feed updates, kill writes, credit returns and ring pointer writes
       change outcomes by cycle timing that a serial model cannot see.
     - high
     - Every outside event has a sequence point *c* + *k*, fixed per event
       type in the specification, and the audit record carries the
       sequencing cycle.
     - ``instrument`` (feed), ``account`` (kill), ``egress`` (credit),
       ``audit`` (consumer, clear) unit tests; top-level ``event_edges``,
       ``kill_pipeline`` and ``kill_bound``
   * - R10
     - Venue busy is routine when every venue port runs at its limit.
     - medium
     - FIFOs of 32 records, venue busy an ordinary sequenced outcome.
     - Top-level ``line_rate`` (prints the venue-busy rate)
   * - R11
     - Account, group and firm sums in one array need three accesses per
       transaction. Kill bits, link updates and a threaded free list
       likewise.
     - medium
     - One array per level, kill bits in flops, separate next and prev
       RAMs, a free-list stack of its own with prefetched slots.
     - ``account`` test (kill bits), ``order_links`` test (next and prev
       RAMs at one operation per cycle), ``order`` test (allocation at one
       per cycle after the never-used counter is spent), ``position`` test
       (back-to-back inserts in one bucket), ``formal`` free-list proof
   * - R12
     - The replace increase and the headroom compare are two wide carry
       chains in D-1.
     - medium
     - Headroom formed at stage 19, D-1 holds one carry-save step and one
       compare.
     - ``make synth TOP=wptr_position`` did not finish (more than two hours
       in ABC mapping on a shared machine) and is in the README's known
       issues; the ``position`` test covers the function
   * - R13
     - A replace right behind a fill or a replace ack prices against a stale
       filled quantity.
     - low
     - Every transaction that reads an order takes stage E's newest value.
     - ``order`` test (fill and replace in adjacent cycles, replace ack
       then replace); top-level ``fill_replace_adjacent`` and
       ``replace_after_ack``
   * - R14
     - A commit moves account 7 from group 1 to group 2 while an order of it
       is live. The cancel releases 1,000 from group 2, and group 1 keeps
       1,000 for good. A multiplier change releases the wrong notional.
     - high
     - Group, firm and M9 are stored in the order when it is accepted, and
       every later reservation, settlement and release uses them.
     - ``model`` self-test, ``order`` test (attributes changed halfway);
       top-level ``commit_between``
   * - R15
     - A rejected duplicate new order sits between a live order and a cancel
       for it. The cancel takes the duplicate as its youngest match and is
       rejected as unknown order, and a replace prices against the
       duplicate.
     - high
     - A live index order at E is the base and overrides young matches.
       Otherwise the base is the young match that was accepted, which is
       known by stage 19.
     - ``order`` test (rejected duplicate between a live order and its
       cancel or replace); top-level ``duplicate_between``
   * - R16
     - The venue refuses a cancel. With no cancel-reject report the order
       stays cancel-pending, and cannot be cancelled again or reached by a
       mass-cancel walk.
     - medium
     - Report type 0x27 cancel reject clears cancel-pending and leaves the
       order and its reservation. The order is eligible for the next
       mass-cancel pass.
     - ``order`` test (cancel reject then a second cancel); ``model``
       self-test; top-level ``venue_cancel_reject``
   * - R17
     - One venue is down with its FIFO full. The mass-cancel walk waits for
       its credit and never cancels the session's orders on venues that are
       up.
     - high
     - An order whose venue has no free credit is skipped, and its venue
       joins the request's retry set (see R20).
     - ``mass_cancel`` unit test; top-level ``mass_cancel_down``
   * - R18
     - A full audit ring stops the sequencer, so reports, cancels and
       mass-cancel steps stop too.
     - high
     - Ring space is claimed at sequencing. A full ring drops the record,
       counts it and fails the gate closed, and the pipeline keeps going.
       The sequencer waits only for its on-chip audit buffer.
     - ``audit`` unit test; top-level ``audit_ring``
   * - R19
     - A replace to total 60 is pending, the venue fills 60, then acks. The
       order stays live with nothing remaining, or wraps to a huge
       reservation when more was filled.
     - medium
     - A replace ack with *T'* - *F* <= 0 ends the order and releases its
       whole reservation.
     - ``order`` test (replace ack that leaves nothing remaining);
       ``model`` self-test; top-level ``replace_ack_empty``
   * - R20
     - Venue 3 holds TREADY low with a full FIFO. Session 0's walk skips its
       venue-3 orders pass after pass and never ends, so session 1's
       disconnect is never walked and a queued host command never finishes.
     - high
     - A walk is one pass. A request with skipped orders goes back to its
       place with the skipped venues as its venue set and is walked again
       only when one of them can take a step, while the round robin moves
       on. Busy stays high meanwhile.
     - ``mass_cancel`` unit test (venue without credit); top-level
       ``mass_cancel_down``
   * - R21
     - A cancel reject lands after a short walk has ended, so the order
       works on for a disconnected session. On a long walk, rejects from any
       session keep adding passes for ever.
     - high
     - Walks no longer retry rejects. A cancel reject applied to an order of
       a session whose link is low raises a disconnect request of that
       session, which merges with a waiting one. A host command leaves a
       rejected order live.
     - ``mass_cancel`` unit test (reject while disconnected); top-level
       ``mass_cancel_reject_relink``
   * - R22
     - ``ARB_STEP_RUN`` has no register, ``MASS_CANCEL`` has no
       ``all_sessions`` bit, a refused write is undefined, and the host can
       only learn that its command finished by getting SLVERR.
     - medium
     - The register table gives ``ARB_STEP_RUN``, ``all_sessions`` and the
       refusal rule (SLVERR, nothing changes). ``MASS_CANCEL_STATUS[1]``
       reads 1 while a host command is in progress.
     - ``csr`` unit test; ``mass_cancel`` unit test (ready output)
   * - R23
     - The walker captures both banks' ``cancel_on_disconnect`` bits when a
       link arrives. A commit clearing the bit lands while the order waits
       for credit, and the step is sequenced in a bank where the bit is
       clear.
     - medium
     - Nothing is captured. The flag of the visited order's account is read
       from the flops in every cycle it waits, in the bank of the next
       sequencing cycle.
     - ``mass_cancel`` unit test (commits during walks)
   * - R24
     - A link falls every 4,000 cycles. Each fall restarts the pass at the
       head, so the walk never reaches the tail and re-steps orders it has
       already cancelled.
     - low
     - A second disconnect no longer restarts a running walk. The walk
       finishes its pass, and the merged request gets one more walk from its
       new boundary.
     - ``mass_cancel`` unit test (second disconnect during a walk)
   * - R25
     - The stated budget of 1.4 ms per list ignores the credit reservation
       and the port rate, and a query can wait for a whole walk.
     - low
     - Budgets stated in the architecture (2.7 ms for 131,072 orders on one
       venue). Queries rank above steps in the internal class, so a query
       waits only for the report run.
     - Not a functional change; ``arbiter`` test (queries and steps
       together)
   * - R26
     - A ``MASS_CANCEL`` at *c* while a walk ends at *c* + 2 lets busy fall
       before the new request has been walked.
     - medium
     - A request waits from *c* + 1, also in its six-cycle capture line, so
       busy stays high.
     - ``mass_cancel`` unit test (busy against the model every cycle)
   * - R27
     - A replace ack or reject reaches an order that is cancel-pending and
       replace-pending, and it is unclear which pending state clears.
     - low
     - Only replace-pending clears. The order stays cancel-pending.
     - Top-level ``mass_step_meets_strategy`` (steps on replace-pending
       orders); no ``model`` self-test case
   * - R28
     - Disconnect coverage refers to the bank of a step that is never
       issued, and a passed-over order leaves no record, so the end of a
       walk cannot be checked after a commit.
     - medium
     - The end-of-request property is stated for accounts whose bit stayed
       set in the active bank from the sequence point to the end of the
       last walk, and every disconnect step must have the bit set in its
       own bank.
     - ``mass_cancel`` unit test
   * - R29
     - Which cancel rejects add to a walk's retry set is not stated.
     - low
     - None do, see R21.
     - ``mass_cancel`` unit test
   * - R30
     - It is unclear whether the query rule of the step run overrides a
       report that the report run still allows.
     - low
     - The step run only picks between the lower classes, and never takes a
       cycle from a report.
     - ``arbiter`` test (report and step runs together); ``make formal``
       arbiter ``prove_steps``
   * - R31
     - A serial model cannot predict which steps occur, so a testbench
       cannot check their outcomes.
     - medium
     - The testbench takes each step from its audit record, and the model
       decides its outcome. The walk is checked by the end-of-request
       property when busy falls.
     - ``mass_cancel`` unit test (steps taken from the unit's outputs);
       every top-level ``mass_*`` test
   * - R32
     - Order unit, no fault found. Cases worked: two reports on one slot at
       distances 1 to 19 (forwarded at E) and 20 (RAM). A cancel, replace or
       step ahead of a report, cancel or replace of its order at distance 1
       (two outcomes), 2 to 18 (D-1 history), 19 (history line at E, where
       the write and the storage read at stage 3 fall in one cycle) and 20.
       A fill that ends an order 1 to 20 cycles behind its accepted replace.
       A report naming a slot 19 to 24 cycles after its new order. Index
       inserts and removes in one bucket at distances 1 to 5 against the
       update read at stage 18, where distance 4 meets the read in one cycle.
     - none
     - None needed in the design. The paragraph on order reads calls stage 6
       E, while the pipeline table and the ``_s7`` signals put E at stage 7.
       The distances do not depend on it, but the text should give one stage
       for E. The history-line rule names cancels and replaces, and we read
       it as covering steps, which are decided like cancels. The text could
       say so.
     - ``order`` test. Its random phase checks every vote and report delta
       against the model and prints the number of same-order transactions
       at each distance from 1 to 31, but it fails on no distance without
       hits and does not count same-bucket index operations. No test yet
       holds a floor. The test needed fails when distance 19 or 20 on one
       order, or distance 4 or 5 on one index bucket, has no hit, as the
       ``rate`` test does for its distances. Seeds 1 to 3 of
       ``make test TESTS=order`` gave 25 to 43 reports and 20 to 33 cancels
       or replaces at each of the distances 19 and 20. The test builds the
       RAMs flat, and the ``ram`` test covers the wrapper on macros.
   * - R33
     - Position store, no fault found. Cases worked: one key, one valid word
       and one account, group or firm met by two transactions at distance 1
       (merged at 21, two outcomes at D-1), 2 to 4 (stage 22, merged at 20,
       19 and 18), 5 to 8 (hold registers, merged at 18, where distance 8
       meets the read at stage 15 in one cycle) and 9 (RAM). An insert of a
       second key into a way that the first key freed within 8 cycles. A
       release that frees an entry, followed by an insert of the same key. A
       replace of a young base at distances 3 and 24.
     - none
     - None needed in the design. The text should say that the key match at
       stage 18 uses the valid words as read from the RAM, before the
       merges. A way freed by key K and refilled with another key within 8
       cycles still holds K in the RAM, so a match against the merged valid
       word would find K there.
     - ``position`` test (same_key_back_to_back,
       inserts_one_bucket_back_to_back, replace_young_and_index_base at
       distances 3 and 24, random phase with resets). The random phase
       repeats the last key in 12% of transactions and fails below 10%, but
       does not count distances 2 to 9. No test yet holds a floor there. The
       test needed counts same-key and same-account pairs at every distance
       from 1 to 9 and fails on a distance without a hit. The test
       builds the RAMs flat, and the ``ram`` test covers the wrapper on
       macros.
   * - R34
     - Session lists, no fault found. Cases worked: insert then remove of one
       order, removes of two neighbours, and a remove of the head right after
       its insert, at distances 1 to 3 (write history), 4 (write presented in
       the cycle before the read) and 5. Heads and counts from distance 1. A
       walker read beside an insert (sees nothing of it) and beside a remove
       (refused). The visit or its next order removed 1 to 4 cycles before or
       1 to 3 cycles after the walker read. A new order decided at D in
       *c* + 1 after a disconnect in *c*, whose insert reaches the head
       registers at the end of *c* + 5, before the boundary load in *c* + 6.
     - none
     - None needed.
     - ``order_links`` test (each directed case at distances 1 to 5, walker
       on a removed order, read result and read ready checked every cycle,
       resets in traffic); ``mass_cancel`` test (slots freed and reused
       during a walk, reset in the middle of a walk). Both build the RAMs
       flat. The ``ram`` test covers the bypass on macros with the input
       register.
   * - R35
     - Account rate state, no fault found. Cases worked: two accepted orders
       or replaces of one account at distance 1 (pair logic), 2 (stage 20), 3
       (stage 19, commit in the same cycle), 4 to 6 (write buffer, where
       distance 6 meets the read at stage 16 in one cycle), 7 (RAM through
       the bypass) and 8. Session TATs at distances 3 and 4. Steps and cancels
       next to a session's orders, which take no token. A reset in traffic
       followed by the init sweep.
     - none
     - None needed.
     - ``rate`` test, which builds the RAM from macros, checks both
       hypotheses of every vote against the serial model, fails if any
       distance from 1 to 7 has fewer than 100 same-bucket tokens, and resets
       twice in random traffic.
