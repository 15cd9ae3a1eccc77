Hartland-TM protocol models
===========================

The ordering and replay rules of the block are checked in two small Murphi
models, written from the interface specification, the microarchitecture and
the notes of ``htm_qm`` and ``htm_drain``. ``make model`` generates each
checker with Rumur, compiles it with ``cc -O2 -mcx16``, runs it to completion
and fails on an error, a failed invariant, a deadlock or a run past five
minutes. It installs nothing and is not part of CI. The models and the make
include are in ``dv/model/``.

Fence and replay model
----------------------

``htm_fence.m`` follows one VOQ through every change of server. It holds:

* the VOQ as an ordered queue, into which frames 1, 2 and 3 of one flow arrive
  at any time
* the drain of each output (uplinks 0 and 1, the packet path): a window state
  (closed, open, closing, rewinding), the dispatch list of up to two frames
  with a started flag each, the start permission, the path bit and the
  handback block
* the read side of each output: the walker queue, the frame in progress, the
  permission it holds and the close handshake
* an ordered channel each way between the drain and the read side of every
  output, carrying start permission, close and close release one way and
  first beat, retire and close acknowledge the other
* the environment: slot boundaries that give the row to uplink 0, uplink 1
  or no uplink (this covers remaps and later slots), circuit ready, down or
  deadline, the reselect close after a frame stops fitting, the starvation
  move and the handback

Dispatch and restore are single transfers between the drain and the table,
because both are valid/ready handshakes. A restore removes the frame from the
dispatch list, so a rewound frame retires when its restore is written. Every
message is handled by a case over the receiver's state, and a message that the
state does not expect is an error.

=============  ================================================================
property       check
=============  ================================================================
ownership      at most one output holds frames of the VOQ, and at most one
               sends one
data           every arrived frame is queued, dispatched or gone, exactly once,
               and no frame leaves twice
order          at every first beat all earlier frames of the flow have ended,
               in full or truncated, and the VOQ stays in arrival order
deadlock       the environment can enter a quiet phase while a server is open
               or about to open. From then on nothing closes and the schedule
               holds, and a state with no enabled rule before every frame has
               left is a deadlock
=============  ================================================================

Queue table pipeline model
--------------------------

``htm_qm_pipe.m`` runs the VOQ table of ``htm_qm`` cycle by cycle for one VOQ.
It holds the entry (head, next with its ready flag, tail, pretail), the
frame-link RAM, the write register, the ordered write queue with forwarding of
the youngest queued match, the fetch lane of one output and the ready flops.
The VOQ is two interleaved frame chains, so the link entry of a frame names
the frame two behind it and a dequeue fetches the entry of the frame it takes.
Each cycle applies, in this order, the returning fetch, the bank port (a fetch
is issued the cycle after its dequeue, reads in the cycle it is granted and
returns one cycle later; a write drains in a cycle without a read), the
registered writes into the queue, the dequeue, the restore and the enqueues of
two lanes in lane order. The bank can be taken by another output's fetch in
any cycle. Dispatch needs the dispatch ready flop, which is high in even
cycles unless the fetch waits for its bank. Enqueue and restore need the
write-queue ready flop, and a restore also needs the fetch lane idle. The
output closes, restores its unstarted frames newest first and retires its
oldest frame at any time, except a frame whose link entry is still being
read. That frame's walk and the read of its cells outlast the wait of a fetch
for its bank, which is at most one grant per other output.

The reference is a FIFO of descriptors updated in the same order. Descriptors
are a symmetric set and are reused as soon as they are freed, and a freed
frame's link entry becomes undefined, so any read of it fails.

=====================  =========================================================
property               check
=====================  =========================================================
dispatch               every dequeued descriptor is the head of the reference
table                  head, tail, ready ``next`` and ``pretail`` match the
                       reference, and every frame but the last two links to
                       the frame two behind it once the queued writes land
fetch                  a slot that is not ready has a fetch out, a fetch
                       waiting for the bank reads an entry that will name the
                       frame behind the head, a fetch in flight carries that
                       frame, no fetch reads an entry never written, and no
                       dequeue takes a descriptor still being fetched
restore                no restore meets a fetch out, and the frame behind the
                       head is held when a restore shifts it
no loss or duplicate   a descriptor in use is in the reference or in the
                       dispatch list, and the reference holds it once
drain                  from every state a state with the VOQ and the dispatch
                       list empty can be reached (liveness)
=====================  =========================================================

Results
-------

``make model`` on the shared machine, with two checker threads each, under a
load average of about 65 for the fence model and about 30 for the pipeline
model. The second pipeline row is the same model with ``NUM_DESC`` set to 4
in a copy, run by ``make model-htm_qm_pipe`` with ``MODEL_TIMEOUT=600``.

=============  ==========================  ============  ========  ======
model          size                        states        run time  result
=============  ==========================  ============  ========  ======
htm_fence      1 VOQ, 3 frames, 3 outputs  501,919       27 s      pass
htm_qm_pipe    1 VOQ, 3 descriptors,       5,298         4 s       pass
               2 lanes, 8-entry write      (30,372
               queue                       rules)
htm_qm_pipe    the same, 4 descriptors     282,448       485 s     pass
                                           (1,525,510
                                           rules)
=============  ==========================  ============  ========  ======

At four descriptors the pipeline model runs past the five-minute limit of
``make model``, so it is kept at three. Three descriptors reach one link
between frames two apart, a fetch behind a three-frame queue and the reuse of
every descriptor. Four reach links in both chains at once.

Neither model found a counterexample to the documented protocol. To show that
the checks can fail we planted one fault at a time in a copy of a model:

=====================================================  ==========================================
fault                                                  reported as
=====================================================  ==========================================
fetch does not forward from the write queue            fetch of a link entry never written
fetch issued for every new head, tail included         table does not match the reference
splice writes the tail's entry, not the pretail's      links of frames two apart
restore writes the head into its link entry            links of frames two apart
no fence between outputs                               ownership
restored frames put back oldest first                  order
rewind begins at the close, not at its acknowledge     unexpected close acknowledge
truncation without a retire                            acknowledge while a started frame has not
                                                       retired
start permission never released after a start          deadlock
=====================================================  ==========================================

What the models decide
----------------------

These points are not fixed by the documents and were chosen as follows.

* A first beat can race a close. The drain must accept a start while closing
  and the read side must take a close after a start, and the frame is then
  truncated or finished by the close. This matches the boundary note of
  ``htm_drain``.
* The handback block lasts until the end of the slot it was raised for. If
  the uplink does not open in that slot, the VOQ stays on the packet path and
  the packet path serves it again from the next slot.
* A splice never drops a fetch. A splice writes the link entry of a frame
  still queued and a fetch reads the entry of a frame already dispatched, so
  they never meet. A restore waits until no fetch of its VOQ is out.
* The bank read forwards from the write queue only, not from the write
  register. The earliest fetch of an entry comes one cycle after the splice
  that wrote it (splice, dispatch of that frame, fetch), so the write has
  entered the queue by the data cycle of the read. The model does not try a
  shorter margin.
* The table's own dispatch ready is enough to keep a dequeue from taking a
  descriptor still being fetched. The drain's wait after a dequeue is needed
  for its views, not for the table.

What they leave out
-------------------

* A second VOQ. The fences are per VOQ, and the model of one VOQ is already
  near the five-minute limit.
* Lengths, wire times, deficits and the fit check. Any frame may stop fitting
  (reselect), and any slot may end.
* The cell walkers and the cell-link RAM. A dispatched frame goes straight to
  the read side's queue, and a close drops it there.
* In the pipeline, the views, the starvation scan and the stamps, port
  parity (both lanes enqueue in every cycle, which is more than the block
  allows), and the dispatches of other outputs beyond their use of the bank.
* Commits. A remap is a boundary that gives the row to another uplink.
