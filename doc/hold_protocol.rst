Fail capture hold protocol
==========================

The fail capture sits in one flow-control loop with the sequencer, the broadcast fabric and
the wrapper fail FIFOs. Slots leave the sequencer root register, reach every wrapper of the
group in the same cycle, and each failing read leaves one entry in its wrapper's fail FIFO and
one bit in the per-slot fail vector that returns to the collector. The collector keeps the
non-zero vectors in order in its vector FIFO and turns them into log records, one per cycle.
Its pops reach the wrappers through a registered fan-out, and the popped entry comes back
through a registered OR tree. Flow control is a single hold register at the root. This note
fixes the rules of that loop as the Murphi model in ``model/cmb_hold.m`` checks them, and
lists the tests that the RTL must pass because of it.

Normal operation
----------------

Latencies
~~~~~~~~~

The loop is built from these fixed latencies, in core clock cycles.

.. list-table::
   :header-rows: 1

   * - name
     - value
     - path
   * - ARRIVE_LAT
     - FABRIC_LAT + WRAP_FLAG_LAT + RETURN_LAT (11 or 12)
     - slot in the root register to its fail vector at the collector
   * - push to vector
     - RETURN_LAT (2)
     - wrapper FIFO push (the fail flag leaves the wrapper in the same cycle) to the vector
   * - P
     - RETURN_LAT + 1 + FABRIC_LAT (4 or 5)
     - wrapper FIFO push to the pop of that entry, when the collector decides on the vector
       as it arrives
   * - record_lat()
     - 2 x FABRIC_LAT + 1 (3 or 5)
     - ``o_pop`` to the record at ``i_rec``: pop fan-out, wrapper record register, OR tree

FABRIC_LAT is 1 for builds of up to 8 instances and 2 for up to 64, which gives the first
and second figures.

Hold sources
~~~~~~~~~~~~

The sequencer issues an idle slot in every cycle after one in which the fabric's root hold
register is set. Every source reaches that register from a register of its own.

.. list-table::
   :header-rows: 1

   * - source
     - its hold register is set for the cycle after one in which
     - path to the root hold register
   * - wrapper fail FIFO
     - at least P entries stay after the pop of that cycle (free entries <= W)
     - ``o_hold_req``, hold tree leaf register
   * - vector FIFO
     - the vectors held plus the vector arriving in that cycle are at least P
     - ``o_hold``
   * - stop
     - stop mode, no abort, and the requested record count after that cycle equals N
     - ``o_hold``

The hold window is

    W = 1 + RETURN_LAT + 1 + FABRIC_LAT + WRAP_FLAG_LAT

which counts the wrapper's hold register, the hold tree (leaf and root registers), the root
slot register, the fabric and the wrapper pipeline up to the fail FIFO push. This gives
W = 13 for builds of up to 8 instances and W = 14 for up to 64. Counted from the cycle in
which a wrapper takes its level, at most W pushes reach its FIFO before the hold stops them,
the push of that cycle included.

The collector loads its hold register from the state of the next cycle (the request count
after this cycle's decision, the vector count with the arriving vector), and the register
enters the root hold register directly. Its path (hold register, root hold register,
fabric, wrapper pipeline, return tree) is therefore W long too. At most W vectors arrive
after the cycle whose level set the hold, and the level already counts the arriving one.
A hold register loaded from the current vector count alone would lengthen the window to
W + 1. We found no case in which that overflows the vector FIFO (T10). Vectors pile up only
while decisions are slower than arrivals, and then the wrapper holds or the stop hold cut in
first. The exact rule keeps the vector FIFO safe on its own.

Every fail FIFO and the vector FIFO has W + P entries (``fail_fifo_depth()``, 17 and 19),
and each asks for hold at P entries. A FIFO that is below P entries when its level is taken
receives at most W more, so W + P - 1 entries are never exceeded. A wrapper that fails on
every read keeps each entry for exactly P cycles and holds P - 1 entries after each pop, so
it is drained at one record per cycle without the hold cutting in. W + 1 entries would be
safe as well, but a memory that returns garbage would then hold issue every few slots for the
whole run.

A wrapper counts the entry popped in the same cycle as free. This is safe because the pop
always takes an entry.

Collector and log
~~~~~~~~~~~~~~~~~

The collector looks at the oldest pending vector once per cycle and makes one decision.
That is the head of the vector FIFO or, with the FIFO empty, the vector arriving from the
return tree. An arriving vector is pushed only if the decision leaves bits of it. Each
wrapper entry is then popped P cycles after its push, so a run in which each wrapper fails
at most once per cycle never holds once the log is full.

- Log not full and no stop: it takes the lowest set bit, pops that wrapper's head entry
  with send, clears the bit, and pops the vector once no bit is left. The log takes the
  instance and the slot's tag and background at the next free record index in that cycle,
  and the address and failing bits when the record arrives, record_lat() cycles after
  ``o_pop``. Records come back in request order, at most one per cycle, so both halves of a
  record meet at one index. ``LOG_COUNT`` and ``LOG_TOTAL`` count a record when its data
  arrives.
- Count mode and log full: it pops every remaining bit's wrapper entry without send in the
  same cycle, adds their number to the saturating overflow counter and pops the vector.

The tag and background of a slot are not sent back by the wrappers. The collector delays
those of the root slot by ARRIVE_LAT cycles, so they meet the fail vector of their slot.
The delay line holds only these fields and has no reset. A one-bit flag per stage, which
is reset, marks read slots for the idle output.

The log count used for "full" and for "holds N" is the number of records requested, not the
number written. The records take record_lat() + 1 cycles from the decision to the log, and a
test on the written count lets the collector request records past N or past the end of the
log (T4). The log order is therefore slot order, then instance order, and every fail is
logged once or counted once. Zero vectors are never pushed.

Stop and resume
~~~~~~~~~~~~~~~

In stop mode the collector stops when the requested count reaches N (MODE.stop_n + 1, so
N = 16 stops at a full log). It asserts the stop hold and makes no further decision. Its
hold register is set in the first cycle of the stop hold, the root hold register one cycle
later, and the last slot is issued in that cycle. Slots already issued complete and their
fails wait in the FIFOs, which the hold sources above keep from overflowing. Stop takes
precedence over count mode, so a stop-mode run never counts overflow. The collector takes
MODE.stop_en and MODE.stop_n at the pass start, so a MODE write between runs never raises a
stop hold while idle.

STATUS.stopped rises DRAIN + 1 cycles after the first cycle of the stop hold at the earliest,
with DRAIN = ARRIVE_LAT + 2 (13 or 14), which covers the last slot's return. It rises later
while a pop or a record is still in flight. The record of the Nth request arrives
record_lat() + 1 cycles after the decision, well inside DRAIN, but the check on the record
path stays because the model shows that a RESUME may otherwise clear a record on its way
(T11).

RESUME is accepted only while STATUS.stopped is set. It clears the log count and the stopped
bit, and the collector continues with the next pending bit, which may be the rest of a
partly logged vector. A RESUME before stopped rises is refused with an error and changes
nothing (T5). An accepted RESUME or ABORT reaches the collector three cycles after it was
served and stopped falls one cycle later. The next access is performed no earlier than
R + 2 cycles after the first was served, so it sees stopped low, and a RESUME served right
behind either of them is refused. CTRL takes one command per write, so ABORT and RESUME
never arrive together. An ABORT served first ends the run with the log kept, and a RESUME
served first empties the log before the ABORT ends the run. Log reads have no side effect.
A stop also applies when the Nth record is the last fail of the run, and the run then needs
one more RESUME to finish. The collector's hold register falls in the cycle after a RESUME
reaches it, and the first slot leaves the root two cycles after that.

Nothing is replayed. Every wrapper receives each slot of the run exactly once and in order,
only with idle slots in between, so the memory sees the same operations as in a straight run.
The records of successive stops, read in order, are then the straight run's fail list in slot
and instance order. Retention exposure grows with the time spent stopped, and a test that
depends on retention timing can differ from a straight run for that reason alone.

End of run
~~~~~~~~~~

The run ends (done, busy low) only when all of these hold: the last slot has been issued,
every slot is back (DRAIN cycles), the vector FIFO and every wrapper fail FIFO are empty, no
pop or record is in flight, and the stop hold is not asserted. The pipeline drain alone is
not enough, because records queued behind a full vector FIFO are otherwise lost or left for
the next run (T6). An error ending of the sequencer is an end of the slot stream and follows
the same rule.

The collector's idle output is a register loaded from the next cycle's state. A read slot
whose vector arrives in the next cycle counts as pending, whether it fails or not, so idle
never reads 1 in a cycle in which a vector arrives. The sequencer's drain ends one cycle after
the last vector has arrived, so idle is already exact when it is used.

Abort and reset
---------------

ABORT while busy (stopped or not) stops issue at once. From that cycle the collector logs and
counts nothing more. It pops one pending vector per cycle and the matching wrapper entries
without counting them, and record reads already requested are still written. Done rises with
aborted set, and stopped cleared, once every slot is back and the FIFOs and the read path are
empty. The log and the overflow counter keep their contents for reading until the next START.
A collector that only clears its vector FIFO leaves entries in the wrapper FIFOs, which hold
the next run and label its records with old data (T7).

A core reset during a stop (or at any other time) returns the whole loop to its reset state:
root register, fabric and return registers, every FIFO pointer, the vector FIFO, the log
count, the overflow counter and the status bits. Pending and logged records are lost. A START
after the reset runs exactly like the first run after power-up.

Decisions fixed by the model
----------------------------

- W formula and the registers it assumes, as above, for every hold source.
- The collector's hold register takes the next cycle's state, with the arriving vector
  counted, so its window is W and not W + 1.
- FIFO depth W + P with hold at P entries, 17 and 19 entries in the shipped builds.
- Full and stop tests use the requested record count.
- The log takes the slot fields at request and the wrapper fields on arrival.
- Stopped rises only with the slot window, the pops and the record path empty.
- RESUME before stopped is refused. RESUME clears the log count only.
- Stop takes precedence over count mode. A stop at the last fail of a run still stops.
- A wrapper counts the entry popped in the same cycle as free.
- The collector decides on the arriving vector when the vector FIFO is empty.
- Done waits for the fail capture to empty, in addition to the pipeline drain.
- Abort discards pending vectors through the normal pop path, keeps the log, and lets
  requested records complete.
- A core reset clears every record, pending or logged.

The sequencer therefore needs an input that tells it the fail capture is empty, and the
collector needs the drain state to drive STATUS.stopped.

The model
---------

The model is one cycle-level Murphi model. One rule firing is one core clock cycle, in which
every register of the loop updates from the values of the previous cycle and the compare
stage chooses any fail pattern for the two wrappers. Host requests (START with a mode, ABORT,
RESUME) and a core reset are separate rules that fire between cycles. A second model of the
pipeline was not needed, because the one path that reads the loop's state and writes it later
(collector decision, wrapper pop, record write) is part of this model cycle by cycle.

A message that a state does not expect is an assertion: a push into a full FIFO, a pop of an
empty FIFO, a wrapper FIFO head that belongs to another slot than the vector, a log write past
the last record, a full log in stop mode, a START with anything left from the last run, and a
RESUME that would clear a record not yet written.

A run has eight slots, so FIFOs of W + P entries would never fill and would check nothing
about the hold. The model gives every FIFO W + 1 entries, the smallest depth at which the
hold rules are safe and one that eight slots can overflow. It also takes one wrapper stage
instead of the RTL's eight, which keeps W below the run length. The P extra entries of the
RTL only keep the hold off at full rate, which the unit bench checks.

.. list-table:: Sizes
   :header-rows: 1

   * - item
     - model
     - RTL
   * - wrappers
     - 2
     - up to 32
   * - slots per run
     - 8
     - program length
   * - fabric, wrapper to FIFO, return stages
     - 1, 1, 2
     - FABRIC_LAT, WRAP_FLAG_LAT, RETURN_LAT
   * - hold registers (wrapper, collector, root)
     - 1, 1, 1
     - 1, 1, 1
   * - hold window W
     - 6
     - 13 or 14
   * - fail FIFO and vector FIFO entries
     - 7 (W + 1)
     - 17 or 19 (W + P)
   * - pop stages, record stages
     - 2, 2
     - 1 + FABRIC_LAT, 1 + FABRIC_LAT
   * - log records, stop N
     - 2, N in {1, 2}
     - 16, N in 1 to 16
   * - overflow counter
     - saturates at 3
     - saturating

Properties checked:

- every pending fail is held exactly once in its wrapper FIFO and once as a vector bit (in the
  return tree, the vector FIFO or a pop in flight), and each pop matches its vector's slot
- log records are written in strictly increasing (slot, instance) order, across resumes
- a stop-mode run never counts overflow, and stopped implies N requested records, the root
  hold register set and an empty window
- the slots in flight are consecutive and end at the last issued one (no skip, no replay)
- idle implies that nothing is in flight and every FIFO is empty
- a busy run that is not stopped goes at most W + 2 cycles without issuing a slot, consuming
  a vector bit or ending
- every state can reach idle (Murphi liveness)

Left out of the model: failing bits and addresses (a FIFO entry carries its slot number),
memory contents and retention, groups and the group switch, the per-instance FAIL_COUNT
counters, IRQ and RUN_CYCLES, the register bridge and APB (a host request takes effect
between two cycles), more than two wrappers, FIFOs deeper than W + 1, and latencies above
the sizes in the table. The property that memory state equals a straight run rests on the
slot-stream check, not on a memory model.

Results
~~~~~~~

``make model`` generates the verifier with rumur, compiles it with ``cc -O2 -mcx16`` and runs
it. The verifier uses one thread per core. The run below was generated with two threads.

.. list-table::
   :header-rows: 1

   * - model
     - states
     - rules fired
     - time
     - result
   * - ``cmb_hold`` as shipped
     - 1,834,746
     - 4,596,536
     - 30 s with 2 threads
     - no error, liveness proved

Counterexamples and tests
-------------------------

Each counterexample below came from the model with one rule changed to the alternative shown,
and each gives one directed test for the RTL at full size. T1 and T6 follow the block's first
outline of the FIFO sizing and of run control. The others are implementation choices that the
outline left open. T1 to T9 were found with the model before the hold requests, the collector
hold and the pops were registered, and their variants were not run again on the current
model. T11 comes from the current model. The unit bench of the collector (``make unit-diag``)
runs the collector's side of T4, T6, T7, T8, T10 and T11 at full size, with the wrappers, trees
and sequencer modelled cycle by cycle.

.. list-table::
   :header-rows: 1

   * - test
     - rule changed in the model
     - model result
     - stimulus (RTL)
     - expected
   * - T1
     - FIFO of exactly W entries
     - no slot issued after START
     - START March C- on fault-free memories, count mode
     - o_hold never asserted, done within the March C- budget
   * - T2
     - W counted without the root register
     - vector FIFO overflow
     - stop mode N = 1, two instances fail on the first read, then one instance fails on every
       read (a memory returning garbage), RESUME after every stop
     - no FIFO assertion fires, one record per stop, concatenated records equal the reference
       model's fail list
   * - T3
     - vector bit kept when its record fills the log (DR-4)
     - wrapper FIFO popped twice
     - count mode, 15 records logged, next slot fails in instances 2 and 9
     - record 16 is instance 2, overflow counter +1, FAIL_COUNT and FIFO levels consistent
   * - T4
     - stop test on the written record count
     - collector passes N, full log in stop mode
     - stop mode N = 16, after 15 records a slot fails in three instances
     - exactly 16 records, stopped, overflow 0, the other two fails are the first records
       after RESUME
   * - T5
     - RESUME accepted while the window drains
     - record in flight cleared with the log
     - stop mode N = 1, RESUME written in the cycles between the stop hold and STATUS.stopped
     - RESUME refused with an error, stopped rises, the log holds the record
   * - T6
     - done after the pipeline drain only
     - run idle with records queued
     - count mode, the last read of the program fails in three instances
     - done only after every record is logged or counted, START right after done logs only
       the new run's fails
   * - T7
     - abort clears the vector FIFO only
     - run idle with wrapper FIFO entries left
     - stop mode N = 1, three fails pending, ABORT after stopped, then START the same run
     - done and aborted, stopped low, log keeps its one record, the second run logs exactly
       what the first did
   * - T8
     - highest instance first
     - log order violated
     - one slot fails in instances 0 and 1
     - record of instance 0 before instance 1
   * - T9
     - (no counterexample)
     - reset rule passes
     - stop mode N = 1 with fails pending, core reset while stopped, then START
     - STATUS and log count at reset values, the run matches the first run after power-up
       in records and RUN_CYCLES
   * - T10
     - (no counterexample) collector hold register loaded from the vector count without the
       arriving vector
     - passes, and the same change in the RTL passes the unit bench
     - stop mode with N below the instance count and every instance failing on every read,
       and stop mode N = 16 with three instances failing on every read
     - no FIFO overflow, records equal the reference model's list
   * - T11
     - stopped rises once the pops have landed, without waiting for the record data
     - stopped while a record is on its way to the log
     - stop mode N = 1 with bursts of fails, RESUME as soon as stopped rises
     - every record read at a stop is complete, the concatenated records equal the reference
       model's fail list
