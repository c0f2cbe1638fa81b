Protocol models
===============

We model-checked the link protocol before writing its RTL, with three small
Murphi models in ``model/``, and added a fourth for the restart exchange
later. They run in the explicit-state model checker
rumur (Debian package ``rumur``), and each one is searched to exhaustion:
every state the model can reach is visited. Two of them cover the messages
between the two ends of one bundle: ``link_messages.m`` takes loss, replay,
the wrap of both sequence spaces, late soft results and a reset of one end,
and ``link_power.m`` takes parking, draining, waking, path restart and moves
between bundles. "Protocol model (messages)" in the review tables means one
of these two. ``replay_pipeline.m`` covers the replay buffer's ACK and
replay pipeline cycle by cycle, and ``restart_exchange.m`` the requests and
answers of one path's restart exchange across DOWNs at either end.

To finish within five minutes on one core, the models are far smaller than
the design. The sizes below are what a full search allows, and the last
sections list what that leaves out.

Message models
--------------

End A is the bundle's leader and sends data flits on two paths. End B is
the follower and sends control flits carrying ACK records for both paths,
its credit count and its link-state word. A data flit waits on its path's
wire, where it can be lost, taken by the hard decoder or escalated. B's
soft decoder holds one block, and its result is either decoded or dropped.
Control flits are taken as they are sent, and those from A can also be
escalated in ``link_messages.m``.

===================== ==================================================
Size                  Value
===================== ==================================================
Paths                 2, one bundle, one VC
Data entries          1 per path
PSN window            2 entries (one kept for replays), 3-bit PSN
BSN                   3-bit, window 2, beyond credit at 2 and 3, old
                      duplicate from 4, ghost serial of 4 bits
Change counter        2 bits, newer by at most 1
Epoch, generation     1 bit each
===================== ==================================================

Each run is limited by budgets, so that its sequence numbers stay in a
small range and the search ends.

===================== ====================== ======================
Budget                ``link_messages.m``    ``link_power.m``
===================== ====================== ======================
New data flits        2                      1
Lost flits and failed 2                      1
soft decodes
Path down             1                      1
Reset of end A        1                      none
Drain started by A    none                   1, path 1 only
Path moves            none                   1, path 1 only
===================== ====================== ======================

``link_messages.m`` starts from a running, initialized bundle whose PSNs are
6 and whose next flit has BSN 6 (serial 14), so its two new flits reach the
wrap of both spaces. A reset of end A takes it back through the restart and
initialization exchanges from there. The two paths of ``link_messages.m``
are a scalarset, so the checker folds states that differ only by swapping
the paths. ``link_power.m`` starts from a running bundle at zero and keeps
to one flit, which is enough for a drain that waits on a replay and for a
replay that wakes a parked path. Its paths are not interchangeable, because
only path 1 is drained or moved.

Link-state words in the models
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The models have no time, so nothing stops an end from changing its word
twice before the partner sees the first change. With a 2-bit counter the
partner can then take every later word as stale, for good. The full design
avoids this with the hold time and the flight limit of "Link-state word and
change counter" in the interface specification, and the models stand in for
those with three rules:

* An end changes its word only after the partner has applied its current
  counter value.
* End A also waits while a data flit on a wire carries a word more than one
  change old, because a word three changes old would read as newer.
* All changes of one rule go out under one counter value, as changes in one
  cycle do.

In ``link_messages.m`` a flit whose word would change the receiving end's
own word (in the initialization exchange) waits until those rules let the
change happen. The deadlock check found the need for these rules (see the
findings below).

End of a run
~~~~~~~~~~~~

Once the budgets are spent, every flit is delivered and both ends have
seen each other's words, a message model has nothing left to do, and every
rule only repeats the state. Such a quiet state is the normal end of a run,
so each message model has a rule that is enabled only there and flips a
ghost bit. Any other state in which every rule only repeats the state is
reported as a deadlock. In ``link_power.m`` a quiet state also needs both
ends to agree on every path, and a path that was moved at one end only may
stay down in it, as "Restart exchange" in the interface specification
requires. The pipeline model has no end state and needs no such rule,
because a free data entry can always take a new flit and a data entry in
use can always move on.

Pipeline model
--------------

The pipeline model holds the replay buffers of two paths, with data entries
(generation, replay mark, current transmission) and PSN entries that point
at data entries.
Input rules latch what arrives in a cycle: ACK records, up to two NAK
records, the timer, a path down, a new flit and a replay grant. The clock
rule then makes one merged update per path (an ACK wins over NAK, timer
and down for the same PSN entry), applies the data entry events of both
paths, issues the replay (which updates the current transmission), takes
a new flit from the entries that were free before the edge, and moves the
replay's data read along a two-cycle pipeline. A ghost fate per
transmission (reading, in flight, received, lost) drives the records.

===================== ==================================================
Size                  Value
===================== ==================================================
Paths                 2, a scalarset
Data entries          1 per path
PSN window            2 entries per path, PSN counted modulo 3
Generation            1 bit
Ghost serial          2 bits, held as an age (see below)
Replay read           2 cycles
NAK records           up to 2 in one cycle
Path down             1 per run
===================== ==================================================

The pipeline only counts PSNs from ``PSN_LOW`` and compares them for
equality, so a space of three is enough. A replay read lasts two cycles,
in which its path opens at most one other replay, one or two PSNs later,
so the read still finds its own PSN entry.

Each reference to a data entry carries the number of new flits the entry
has taken since the reference was made, instead of a serial, so a
reference is current exactly when that age is zero. This checks the same
thing as a serial and folds states that differ only in the serial.

Restart exchange model
----------------------

The two message models run a restart as one step, with both ends DOWN and
the wires empty, so they never see an answer that outlives its request.
``restart_exchange.m`` has the two ends of one path and nothing else. Each
end is DOWN, WAKING or up, and sends control flits with its request, its
answer, the record of the epoch it accepted, its transmit epoch and its
``RESTART`` flag. Each direction's wire holds two flits in order, and an end
does not queue a flit equal to the last one on its wire, since a repeat
adds nothing. Flits can be lost, either end can go DOWN at any time, and the
start state is a path up in epoch 0 at both ends.

===================== ==================================================
Size                  Value
===================== ==================================================
Ends                  2, a scalarset
Wire                  2 flits each way
Epoch                 1 bit
Budgets               2 DOWNs and 2 lost flits in all
===================== ==================================================

The model has no time, so two timing rules of the specification are
guards, kept with two ghost bits in each flit.

* An end wakes only when every flit it sent before its DOWN has arrived
  (``RESTART_HOLDOFF`` exceeds the longest flight). A flit that is still on
  the wire into an end when it wakes arrives before the end has lock, two
  markers and at least 1,025 cycles later, and is dropped.
* Each end counts the partner's DOWNs since it last took a flit from the
  partner's current run. Receive silence can take it DOWN at any time once
  that count is one, and the partner cannot wake while the count is two,
  because a path that hears nothing over two hold-offs and a lock has
  passed ``SILENCE_LIMIT`` plus two flights.

A search with the rule of the specification before the fix (any
``RESTART_ACK`` counts) breaks the epoch invariant below in 1,018 states,
and one without the second request of step 2 breaks the liveness property.
Both copies were run by hand and are not kept.

Checks
------

Each model checks invariants and assertions in every state, rumur's
deadlock check and one liveness property. The deadlock check runs in its
default mode (``stuttering``), which reports a state where every enabled
rule only repeats the state, as well as one where no rule is enabled. The
liveness property asks that from every reachable state some sequence of
rules leads to a given condition.

=========================================== ===========================
Check                                       Model
=========================================== ===========================
Released flits come out in BSN order, each  messages, power
once, with the lap checked by a ghost
serial
Every accepted flit is held by A or by B    messages, power
A data entry is freed only after B received messages, power, pipeline
its flit
An old duplicate was really delivered       messages, power
A flit never lands beyond the credit        messages, power
A newer word from B is never taken as stale messages, power
A data entry in use is owned by exactly     pipeline
its one open transmission or by its mark
An open PSN entry of the current            messages, power,
generation refers to its own flit           pipeline
A replay read finds the flit it started on  pipeline
The last usable path is never parked        power
A parked path holds no data entry in use    power
Ends that are both up hold each other's      restart
epochs
An end that stopped requesting is never     restart
held by the partner in another epoch
No deadlock (the quiet end state of a       all four
message model excepted)
Every state can reach a quiet state         messages, power
(liveness)
Every state can reach one with every data   pipeline
entry free (liveness)
Every state can reach one with the path     restart
up at both ends (liveness)
=========================================== ===========================

Each review finding that the models reach has a cover, and every verifier
reports each cover with its hit count. A verifier exits non-zero on a
failed invariant or assertion, an unexpected message (a Murphi ``error``),
a deadlock, a liveness property that does not hold or a cover that was
never hit.

Running the models
------------------

``make model`` runs each model once from the repository root, with the
options below. It is not part of CI. Every model must finish within five
minutes, and a run that does not is a failure. The build folder is any
scratch folder outside the repository (here ``$BUILD``), and NAME stands
for each model in turn.

.. code-block:: sh

   rumur --threads 1 --deadlock-detection stuttering model/NAME.m --output $BUILD/NAME.c
   cc -O2 -mcx16 -std=c11 -o $BUILD/NAME $BUILD/NAME.c -lpthread
   $BUILD/NAME

Symmetry reduction is rumur's default (``heuristic``), which can visit
more states than an exact reduction would.

Results
-------

Measured with ``make model`` while other jobs loaded the machine (a load
of 20 to 24 on eight cores), so the times are only a guide. Each time
includes the liveness pass and excludes compiling.

================== ============ ======== =====================================
Model              States       Time     Result
================== ============ ======== =====================================
link_messages      676,895      73 s     No error, every cover hit
link_power         291,380      27 s     No error, every cover hit
replay_pipeline    748,812      71 s     No error, every cover hit
restart_exchange   11,652       1 s      No error, every cover hit
================== ============ ======== =====================================

``restart_exchange`` was added later. In the ``make model`` run that
added it, at a load of about 47, the four took 289, 101, 237 and 1
seconds, each within the five-minute limit.

What the models leave out
-------------------------

The sizes above are the first limit. Anything that needs a third flit in
flight, a second data entry on a path, a PSN window beyond two or more
than the budgeted losses, downs, resets, drains and moves is not explored.
``link_messages.m`` sends only two new flits, so it reaches the wrap of
each space once, and its credit window is full only when both flits are
out. With three new flits it did not finish within five minutes, and
neither did the earlier four. ``link_power.m`` drains only once, so
a second park after a wake is not explored. With two drains it took
210 seconds, too close to the limit. ``replay_pipeline.m`` has one path
down per run.

Both message models leave out the second VC, the flit store's slot
reservations, the multipath scheduler's weights, the keepalive and the
bundle timeout, a reset of end B, and data flits from B to A. Control
flits from B are neither lost nor delayed, so stale ACK records and credits
at A are not explored, and no word from B is ever stale at A.
``link_messages.m`` has no parking and no moves. ``link_power.m`` has no
reset, so no initialization exchange, and sends one flit, so it never
reaches a wrap. Moves happen only while no path is draining or parked.

In ``link_messages.m`` a word from A is never stale at B either. A's word
changes only when a path goes down or restarts or when its initialization
ends, and in each case a data flit on a wire holds back every later word
on its path. The cover for a stale word from A is therefore in
``link_power.m`` only, where a park change meets a data flit on the wire.

The word rules above keep each end at most one change behind the other.
The models therefore never see a word that is several changes behind, nor
two changes merged under one counter value by the hold time.

The models do not exempt a word with ``INIT`` set from the counter
comparison and have no 1,024-cycle guard after answering. They rely on the
counter for both, so those two rules of the specification are not checked.

Several timing facts are modelled as guards, because the models have no
time. The specification states each as a timing rule.

* The replay timer never expires while a flit of its path is on the wire
  or pending in the partner's soft decoder. Because control flits from B
  are never lost, it expires only when a flit of its path was lost.
* Repeated timeouts take a path down before its PSNs run half the space
  ahead of the receiver.
* A path restart waits until the other path's wire is empty.
* A soft decode ends before the bundle sends BSN_OLD more flits.

The pipeline model leaves out the data RAM's write by link transmit,
restart of the PSN numbering and the epoch.

The restart exchange model has one path, so an end that is up and answers
because another path's word shows ``RESTART`` is left out, as are data
flits, the bundle and position check and the link-state counter. Its flits
are all taken in order, and an end that is up takes a flit with ``RESTART``
as a new restart. Receive silence and the lock are the guards above, not
timers, so the model shows which orders of events are safe, not how wide a
window is at full size.

Progress is checked only without a bound. The liveness properties show
that no run can get stuck for good with work left, but not how soon the
work finishes. No model checks bounded progress. A bound on the rules
between deliveries cannot hold in these models, because they let control
flits repeat without end and let the pipeline's timer and grants wait for
ever, and they have no fairness to rule that out.

Findings and decisions
----------------------

Each of the first three items below was a counterexample of an earlier
version of the message model, and each is a planned test in the test plan.

#. Initialization acknowledgment survives a reset. B still showed its
   acknowledgment of the first initialization when A was reset, so it
   ignored A's new one. We clear the acknowledgment when every path of the
   bundle is down.
#. Late soft result after initialization. A's reset left one of A's flits
   in B's soft decoder. The other path restarted and ran the
   initialization, and the late result then landed in the fresh window.
   B now takes an initialization only when no block of the bundle is
   pending.
#. Credits from before initialization. A control flit sent before B's
   initialization raised A's fresh credit count. Credits in a flit are now
   applied only when its link-state word is not older than the last one
   applied, and the initialization acknowledgment loads the count.
#. Receiver map off by one. The model's own first receive map advanced the
   base past a missing PSN. This was a fault of the model, not of the
   protocol.
#. A soft result for a path that is down. The cover for a late soft
   result from an old epoch was never hit, because a restart waits until
   no block of the path is pending, so a late result never meets a newer
   epoch. It can arrive while its path is still down, and the model then
   took the path's last epoch as current. The specification now says that a
   path that is down has no receive epoch, and the cover is hit.
#. One-bit epoch and small counters need time. A record, a word or a soft
   result that outlives two restarts or half the sequence space is read as
   new. At full size this is ruled out by the timing rules of the
   specification, and the models state them as guards.
#. Words changed faster than the partner could see them. The first full
   search of ``link_power.m`` stopped in a state where only control flits
   could move. A started a drain, and a path went down before B saw the
   drain, so A's counter was two ahead of B's and every later word from A
   was dropped as stale. In a second trace a data flit carried a word three
   changes old, which the 2-bit counter read as newer. At full size each
   counter value is held for 16 cycles, a word is at most 112 cycles old
   and a word up to seven changes ahead is taken as newer, so neither
   trace carries over. Both were faults of the model, which now follows
   the word rules above. The same fault had let the earlier bounded
   runs hit the covers for a stale word from B, although B's words reach A
   in order. That cover is now an error check.
#. Restart answers across a DOWN. ``restart_exchange.m`` was written once
   the RTL existed, to check the rule that matches ``RESTART_ACK`` with the
   record of the new epoch (design review LF-1). Its first full search
   stopped on a second case (LF-2): an end that had its answer kept it when
   the partner restarted, and stopped requesting for good. An end now
   requests again on a request of the other epoch after an accept.

We also tried an assertion that a link-state word with the same counter as
the last applied one has the same content. ``link_power.m`` broke it at once:
with the model's 2-bit counter, B missed four of A's changes and then got a
newer word with the same counter. At full size the counter has 16 values
and a word is at most 112 cycles old, so an equal counter on a different
word is always the newer word, and we apply an equal counter again.

The decisions that the models needed are rules in the interface
specification, in the sections on the link protocol:

* NAK, timeout and path down close the PSN entry they act on, and the
  replay mark lives in the data entry. A data entry then has at most one
  open PSN entry, its current transmission, so the generation check never
  rejects an ACK in the models and stays as a guard.
* In one cycle an ACK wins over NAK, timeout and path down for the same
  PSN entry, and a freed data entry can be taken by a new flit from the
  next cycle.
* A replay grant for a path that goes down in the same cycle is dropped
  and the mark stays.
* A soft result outside its path window, from an old epoch or for a path
  that is down goes to the flit store only.
* A change counter equal to the last applied one is applied again.
* Restart words are exempt from the counter comparison and load it.
* The initialization acknowledgment is cleared when every path of the
  bundle is down, and an initialization is taken only with no block of
  the bundle pending.
* Credits are applied only with a link-state word that is not older than
  the last one applied, and the initialization acknowledgment loads the
  count.
