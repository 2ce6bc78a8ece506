Fail capture hold protocol
==========================

The fail capture sits in one flow-control loop with the sequencer, the broadcast fabric and
the wrapper fail FIFOs. Slots leave the sequencer root register, reach every wrapper of the
group in the same cycle, and each failing read leaves one entry in its wrapper's fail FIFO and
one bit in the per-slot fail vector that returns to the collector. The collector keeps the
non-zero vectors in order in its vector FIFO and turns them into log records, one per cycle.
Flow control is a single hold at the root. This note fixes the rules of that loop as the
Murphi model in ``model/cmb_hold.m`` checks them, and lists the tests that the RTL must pass
because of it.

Normal operation
----------------

Hold sources
~~~~~~~~~~~~

The sequencer issues an idle slot in every cycle in which any of the following is asserted.

.. list-table::
   :header-rows: 1

   * - source
     - asserted while
     - path to the sequencer
   * - wrapper fail FIFO
     - free entries <= W, where an entry popped in the same cycle counts as free
     - ``o_hold_req`` (combinational from the registered count and ``i_fifo_pop``), OR tree with RETURN_LAT registers, ``i_hold``
   * - vector FIFO
     - free entries <= W
     - collector output, no register
   * - stop
     - stop mode and the log holds N records
     - collector output, no register

The hold window is

    W = RETURN_LAT + 1 + FABRIC_LAT + WRAP_FLAG_LAT

which counts the return tree, the root register, the fabric and the wrapper pipeline up to the
fail FIFO push. This gives W = 12 for builds of up to 8 instances and W = 13 for up to 64.
The collector's own hold skips the return tree, but the fail vectors reach it RETURN_LAT
cycles after the wrapper push, so its window is the same W. Every register added to either
loop (a registered ``o_hold_req``, a registered collector hold) adds one to W.

Every fail FIFO and the vector FIFO has at least W + 1 entries. We use 16 in every shipped
build, so issue continues while two or three records wait. With exactly W entries the
hold condition holds for an empty FIFO, and the run never issues a slot (test T1 below).

A wrapper pop is registered at the collector and always takes an entry, so the wrapper may
count that entry as free in the cycle of the pop. If the hold is low in cycle c, at least
W + 1 entries are free after the pop of cycle c, and the at most W + 1 pushes of cycles c
to c + W still fit. Without this rule a wrapper that fails on every read holds three
entries in steady state and would raise its hold in the max build, where the hold starts
at 16 - 13 = 3 entries.

Collector and log
~~~~~~~~~~~~~~~~~

The collector looks at the oldest pending vector once per cycle and makes one decision.
That is the head of the vector FIFO or, with the FIFO empty, the vector arriving from the
return tree. An arriving vector is pushed only if the decision leaves bits of it. A wrapper
entry is then popped three cycles after its push (return tree, decision, pop register), so a
run in which each wrapper fails at most once per cycle never holds once the log is full.

- Log not full and no stop: it takes the lowest set bit, requests the head entry of that
  wrapper's fail FIFO, clears the bit, and pops the vector once no bit is left. The record
  (failing bits and address from the wrapper, tag from the vector) is written when the entry
  arrives.
- Count mode and log full: it requests a pop of every remaining bit's wrapper entry in the
  same cycle, adds their number to the saturating overflow counter and pops the vector.

The log count used for "full" and for "holds N" is the number of records requested, not the
number written. The wrapper pop and the record data take a few cycles to travel, and a test on
the written count lets the collector request records past N or past the end of the log
(T4). The log order is therefore slot order, then instance order, and every fail is logged
once or counted once. Zero vectors are never pushed.

Stop and resume
~~~~~~~~~~~~~~~

In stop mode the collector stops when the requested count reaches N (MODE.stop_n + 1, so
N = 16 stops at a full log). It asserts the stop hold and makes no further decision. Slots
already issued complete and their fails wait in the FIFOs, which the hold sources above keep
from overflowing. Stop takes precedence over count mode, so a stop-mode run never counts
overflow. The collector takes MODE.stop_en and MODE.stop_n at the pass start, so a MODE
write between runs never raises a stop hold while idle.

STATUS.stopped rises in the first cycle in which the stop hold is asserted, no slot is in the
root register, the fabric, a wrapper pipeline or the return tree, and no record is on its way
from a wrapper FIFO to the log. In RTL terms the collector counts DRAIN cycles of the stop
hold, because the last slot left the root register no later than the first of them, and
sets stopped in the cycle after the count is reached with an empty record read path.

RESUME is accepted only while STATUS.stopped is set. It clears the log count and the stopped
bit, and the collector continues with the next pending bit, which may be the rest of a
partly logged vector. A RESUME before stopped rises is refused with an error and changes
nothing (T5). Stopped falls in the cycle in which an accepted RESUME or ABORT reaches the
collector, so a RESUME served right behind either of them is refused. CTRL takes one
command per write, so ABORT and RESUME never arrive together. An ABORT served first ends the
run with the log kept, and a RESUME served first empties the log before the ABORT ends the
run. Log reads have no side effect. A stop also
applies when the Nth record is the last fail of the run, and the run then needs one more
RESUME to finish.

Nothing is replayed. Every wrapper receives each slot of the run exactly once and in order,
only with idle slots in between, so the memory sees the same operations as in a straight run.
The records of successive stops, read in order, are then the straight run's fail list in slot
and instance order. Retention exposure grows with the time spent stopped, and a test that
depends on retention timing can differ from a straight run for that reason alone.

End of run
~~~~~~~~~~

The run ends (done, busy low) only when all of these hold: the last slot has been issued,
every slot is back (DRAIN cycles), the vector FIFO and every wrapper fail FIFO are empty, no
record read is in flight, and the stop hold is not asserted. The pipeline drain alone is not
enough, because records queued behind a full vector FIFO are otherwise lost or left for the
next run (T6). An error ending of the sequencer is an end of the slot stream and follows the
same rule.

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

- W formula and the registers it assumes, as above.
- FIFO depth at least W + 1 with hold while free <= W, 16 entries in every build.
- Full and stop tests use the requested record count.
- Stopped rises only with the slot window and the record read path empty.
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
     - 1, 2, 2
     - FABRIC_LAT, WRAP_FLAG_LAT, RETURN_LAT
   * - hold window W
     - 6
     - 12 or 13
   * - fail FIFO and vector FIFO entries
     - 8 (W + 2)
     - 16
   * - wrapper pop and record data stages
     - 1, 1
     - 1, 1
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
- a stop-mode run never counts overflow, and stopped implies N requested records and an empty
  window
- the slots in flight are consecutive and end at the last issued one (no skip, no replay)
- idle implies that nothing is in flight and every FIFO is empty
- a busy run that is not stopped goes at most W cycles without issuing a slot, consuming a
  vector bit or ending
- every state can reach idle (Murphi liveness)

Left out of the model: failing bits and addresses (a FIFO entry carries its slot number),
memory contents and retention, groups and the group switch, the per-instance FAIL_COUNT
counters, IRQ and RUN_CYCLES, the register bridge and APB (a host request takes effect
between two cycles), more than two wrappers, and latencies above the sizes in the table.
The property that memory state equals a straight run rests on the slot-stream check, not on
a memory model.

Results
~~~~~~~

``make model`` generates the verifier with rumur, compiles it with ``cc -O2 -mcx16`` and runs
it. The verifier uses one thread per core.

.. list-table::
   :header-rows: 1

   * - model
     - states
     - rules fired
     - time
     - result
   * - ``cmb_hold`` as shipped
     - 1,412,439
     - 3,771,905
     - 51 s with 2 threads
     - no error, liveness proved

The same model with W + 1 entries per FIFO also passes (1,044,047 states). Before the
same-cycle pop and the arriving-vector decision were added, the model reached 2,217,053
states and also passed.

Counterexamples and tests
-------------------------

Each counterexample below came from the model with one rule changed to the alternative shown,
and each gives one directed test for the RTL at full size. T1 and T6 follow the block's first
outline of the FIFO sizing and of run control. The others are implementation choices that the
outline left open.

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
