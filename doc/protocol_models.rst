Protocol models
===============

We model-checked the link protocol before writing its RTL, with three small
Murphi models in ``model/``. They run in the explicit-state model checker
rumur (Debian package ``rumur``). Two of them cover the messages between the
two ends of one bundle: ``link_messages.m`` takes loss, replay, the wrap of
both sequence spaces, late soft results and a reset of one end, and
``link_power.m`` takes parking, draining, waking, path restart and moves
between bundles. "Protocol model (messages)" in the review tables means one
of these two. ``replay_pipeline.m`` covers the replay buffer's ACK and replay
pipeline cycle by cycle.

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
small range.

===================== ====================== ======================
Budget                ``link_messages.m``    ``link_power.m``
===================== ====================== ======================
New data flits        4                      1
Lost flits and failed 2                      1
soft decodes
Path down             1                      1
Reset of end A        1                      none
Path moves            none                   1, path 1 only
===================== ====================== ======================

``link_messages.m`` starts from a running, initialized bundle whose PSNs are
6 and whose next flit has BSN 6 (serial 14), so two new flits reach the wrap
of both spaces. A reset of end A takes it back through the restart and
initialization exchanges from there. ``link_power.m`` starts from a running
bundle at zero and keeps to one flit, which is enough for a drain that waits
on a replay and for a replay that wakes a parked path.

Pipeline model
--------------

The replay buffers of two paths, with data entries (generation, replay
mark, current transmission) and PSN entries that point at data entries.
Input rules latch what arrives in a cycle: ACK records, up to two NAK
records, the timer, a path down, a new flit and a replay grant. The clock
rule then makes one merged update per path (an ACK wins over NAK, timer
and down for the same PSN entry), applies the data entry events of both
paths, issues the replay (which updates the current transmission), takes
a new flit from the entries that were free before the edge, and moves the
replay's data read along a two-cycle pipeline. A ghost fate per
transmission (reading, in flight, received, lost) drives the records.
The sizes are two paths, one data entry and a PSN window of two per path,
a 2-bit PSN and a 1-bit generation.

Checks
------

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
A data entry in use is owned by exactly     pipeline
its one open transmission or by its mark
An open PSN entry of the current            all three
generation refers to its own flit
A replay read finds the flit it started on  pipeline
The last usable path is never parked        power
A parked path holds no data entry in use    power
=========================================== ===========================

Each review finding that the models reach has a cover, and every verifier
reports each cover with its hit count. A verifier exits non-zero on a
failed invariant or assertion, an unexpected message (a Murphi ``error``),
a deadlock or a cover that was never hit.

Running the models
------------------

``make model`` runs each model once from the repository root, with the
options below. It is not part of CI. Every model must finish within five
minutes. The build folder is any scratch folder outside the repository
(here ``$BUILD``), and NAME stands for each model in turn.

.. code-block:: sh

   rumur --bound 16 --threads 1 model/link_messages.m -o $BUILD/link_messages.c
   rumur --bound 16 --threads 1 --deadlock-detection stuck model/link_power.m -o $BUILD/link_power.c
   rumur --bound 26 --threads 1 model/replay_pipeline.m -o $BUILD/replay_pipeline.c
   cc -O2 -mcx16 -std=c11 -o $BUILD/NAME $BUILD/NAME.c -lpthread
   $BUILD/NAME

The verifiers run on one thread. With several threads the search is not
strictly breadth first, so a state first reached by a longer trace can be
cut at the bound, and the run then covers fewer than all traces up to its
bound. Runs on all cores reached bounds 18 and 20 for the message models in
under 90 seconds, but the state count of one model at one bound changed by a
quarter from run to run, so we do not count them.

``link_power.m`` ends every trace in a quiet state once its one flit is
delivered. A quiet state only repeats itself, which rumur's default check
would call a deadlock, so this model checks only for states in which no rule
is enabled at all.

Results
-------

Measured with the commands above while other jobs were loading the
machine, so the times are only a guide.

================== ====== ============ ======== ===========================
Model              Bound  States       Time     Result
================== ====== ============ ======== ===========================
link_messages      16     2,008,415    111 s    No error, every cover hit
link_power         16     1,358,847    83 s     No error, every cover hit
replay_pipeline    26     1,148,725    64 s     No error, every cover hit
================== ====== ============ ======== ===========================

What the models leave out
-------------------------

All three models run to a depth bound, so a fault that needs a longer
trace than 16 rules (``link_messages.m`` and ``link_power.m``) or 26
clock and input rules (``replay_pipeline.m``) is not found. Runs
without a bound went past five minutes. ``link_messages.m`` without its
budgets stopped at the limit after about 35 million states, and
``link_power.m`` at its final sizes after about 10 million, both with a
growing queue. A liveness property needs an unbounded run, so the models
carry none. We tried rumur's liveness on ``link_power.m`` (every accepted
flit delivered, no drain left hanging), and that run did not finish either.
Progress is checked only by the deadlock check, and a control flit can
always be sent on a path that is up, so that check only finds states where
every path is stuck. Bounded progress is not checked by any model.

Both message models leave out the second VC, the flit store's slot
reservations, the multipath scheduler's weights, the keepalive and the
bundle timeout, a reset of end B, and data flits from B to A. Control
flits from B are neither lost nor delayed, so stale ACK records and credits
at A are not explored. ``link_messages.m`` has no parking and no moves.
``link_power.m`` has no reset, so no initialization exchange, and sends
one flit, so it never reaches a wrap. Moves happen only while no path is
draining or parked.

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
