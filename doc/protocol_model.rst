Table access protocol model
===========================

The table SRAMs are shared by the datapath, the APB port, the scrubber, the
write-back register and the commit walk, and every one of them reads or writes
on a fixed phase of the crossing. We checked that schedule with a Murphi model
(``dv/model/table_access.m``) before the maintenance logic of ``dct_mem`` was
written. ``make model`` generates the checker with rumur, compiles it and runs
it. It is not part of CI.

The model is one ``dct_mem`` slice, cycle by cycle over the 9 phases of a
crossing, together with the parts of ``dct_cfg`` that decide which bank the
slice may touch. Everything the slice does is in it: datapath reads through
the slice decoder, APB read-modify-write and reads through the maintenance
decoder, scrub reads and write-back in phase 8, in-line write-back, row and
bank clear, the commit walk, the swap at BC0, the drain, ROLLBACK and CANCEL.
It has only the stalls the specification states (a walk waits for the drain,
an APB transfer waits for its slot) and no bypass.

Size
----

.. list-table::
   :header-rows: 1

   * - Item
     - In the model
     - In the design
   * - slices
     - 1, started either as a CAL slice (reads in the tag crossing) or as a
       JET slice (reads 4 crossings after the tag)
     - 18 CAL, 2 JET
   * - rows per bank
     - 2
     - 8 (CAL), ``CORE*4`` (JET)
   * - banks
     - 2
     - 2
   * - row content
     - value 0 or 1, and clean, correctable or uncorrectable
     - 222 data bits and the codeword
   * - decoder latency
     - 3 cycles after the 1-cycle SRAM read
     - same
   * - drain
     - 9 crossings
     - 9 crossings
   * - orbit
     - 2 crossings
     - ``ORBIT_LEN`` (3564 at reset)
   * - commit target
     - the next BC0
     - any orbit
   * - upsets per run
     - 1 (soft, stuck cell or uncorrectable burst), at any row, bank and cycle
     - any

The codec is abstracted to the three outcomes. A soft upset makes a row
correctable until it is written. A stuck cell makes it correctable again after
every write, which is what keeps the write-back register busy. A burst makes
it uncorrectable until it is written. The datapath reads row ``phase % 2`` of
its tagged bank in phases 0 to 7, and the scrub address in each phase 8 is left
free, which covers every order of the scrub walk. Two data values are enough,
because every lost write the model can produce puts back a value that differs
from the acknowledged one. Fields of idle requests are undefined, so they do
not multiply the states.

Properties
----------

.. list-table::
   :header-rows: 1

   * - Property
     - How it is checked
   * - No acknowledged write is lost
     - Each row has a ghost copy of the last value written by APB or a clear.
       In every state, every row that is not uncorrectable holds that value,
       so a stale write-back that restores old data fails at once.
   * - Reads return the right data
     - Every datapath and APB read that is not uncorrectable returns the ghost
       value.
   * - No crossing reads a bank that is being written
     - A shadow-side write asserts that neither the active bank nor the tag of
       any crossing that still has reads to do names its bank. Every SRAM
       asserts one access a cycle.
   * - The pointer moves only at an armed BC0 or at the BC0 after an accepted
       ROLLBACK
     - Checked at every flip, together with the next property.
   * - A commit fails rather than swaps once an uncorrectable shadow row has
       been found before the decision point
     - A ghost flag records every uncorrectable result on the shadow bank
       while a commit is pending. A flip with the flag set fails.
   * - A matching checksum arms the commit
     - The walk must see every shadow row once, in row order, with the ghost
       values.
   * - No APB transfer hangs
     - A transfer may be pending over at most 4 phase 8 cycles. A commit ends
       by construction at its target BC0, and a drain after 9 crossings.

Results
-------

.. list-table::
   :header-rows: 1

   * - Run
     - States
     - Rules fired
     - Time
     - Memory
   * - ``make model``, rumur 2025.02.02, 8 threads
     - 26,796,436
     - 128,059,744
     - 275 s (682 s of CPU time)
     - 2.2 GB

No property fails. The machine was shared with other jobs during the run (a
load of about 17 on 8 threads), and another run of the same model took 477 s
while a second copy of it was still running, so the wall time depends on the
load. The CPU time is the steadier figure.

The bound of 4 phase 8 cycles is tight. With a bound of 3 the model finds an
APB read of the active bank that waits for a write-back, a scrub read and a
second write-back before its turn.

What the model leaves out
-------------------------

The first version of the model (two upsets per run, data values 0 to 2,
commit targets up to two BC0s ahead, free datapath row order) ran past five
minutes and was cut down to the size above. The cut-down model does not cover:

- two rows with pending corrections at once, so the rule that a correction of
  another row replaces a correction of the row written back last is never
  exercised, and neither is a row that turns uncorrectable while its
  correction is pending;
- a commit armed across a BC0 that is not its target;
- more than one slice, so two positions serving one APB transfer or one
  commit walk over several SRAMs are not modeled;
- the banked parameter registers, the epoch and the output frame;
- reset in mid-operation, resync other than as a CANCEL, and the post-reset
  bank clear (the model starts after it).

A wrong checksum and a target orbit already past both end the commit like a
CANCEL at the end of the walk, which the model already contains.

Decisions
---------

The rules below were not fixed before the model was written. Each one is what
the model checks, and the first three are needed for the properties to hold.

1. A shadow-side access checks the pointer and the drain in the cycle it
   issues, not when the APB transfer starts. An APB read that was accepted for
   a phase 0 to 7 slot of the shadow bank and finds that bank active or in use
   after a swap is served in phase 8 instead.
2. A pending write-back is discarded when its SRAM receives any other write
   (read-modify-write, row or bank clear) before the write-back is performed.
   The rule that drops a correction whose SRAM was written after its read
   covers only corrections still in the decoder.
3. When a commit ends (swap, failure or CANCEL), walk reads still in the
   maintenance decoder are discarded, so a new COMMIT starts its walk from the
   first row with an empty decoder.
4. In phases 0 to 7 of the shadow bank an APB transfer has the slot before the
   commit walk. The walk takes every free slot.
5. The write of a read-modify-write uses the first phase 0 to 7 slot after the
   decoded row is available, at the earliest 4 cycles after its read.
6. Corrections found by the maintenance decoder (read-modify-write, walk, APB
   read of the shadow) are not queued for write-back. The read-modify-write
   rewrites the row anyway.
7. Any read that finds an uncorrectable row in the shadow bank while a commit
   is pending, up to and including the decision phase 8, fails the commit
   with UE. Besides the walk and the scrubber this includes an APB read of
   the shadow and an in-line read of a bank that is still draining. A
   result arriving after the swap belongs to the new active bank.
8. The stale rules work per SRAM, not per row. Any write to an SRAM, a
   write-back of another row included, drops every correction read from that
   SRAM before the write.
9. The scrubber always has a row to read, so a write-back takes at most every
   other phase 8. An APB read of a bank in use is served by the fourth phase
   8 after it starts at the latest (write-back, scrub, write-back, APB read)
   and completes 4 cycles later.

Counterexamples and tests
-------------------------

Each counterexample below was found by the model before the matching
decision was added, and found again by a copy of the final model with that
decision taken out. The step count includes the start state, the clock steps
and the stimulus events.

.. list-table::
   :header-rows: 1

   * - Counterexample
     - Steps
     - Directed test
   * - A commit to bank B is armed, and an APB read of a row of bank B
       starts in the decision phase 8. The swap makes B active at phase 0 of
       the BC0 crossing, and the read issues in that cycle on the SRAM that the
       CAL datapath reads. (Decision 1)
     - 24
     - ``mem_read_across_swap``: arm a commit and start an APB read of a CAL
       row and a JET row of the bank that becomes active, once in the
       decision phase 8 and once in each of the 8 cycles before it. Repeat
       with ROLLBACK instead of the commit. Each read must return the written
       row, and every frame around the swap must match the model.
   * - COMMIT, CANCEL one cycle after the walk issues its first read, and
       COMMIT again at once. The first walk's read completes into the second
       walk, which sees rows out of order and fails with MISMATCH although
       COMMIT_CRC is correct. (Decision 3)
     - 11
     - ``mem_cancel_recommit``: with a correct COMMIT_CRC, write COMMIT,
       CANCEL and COMMIT back to back for every offset from 0 to 8 cycles
       between the first COMMIT and the CANCEL. The last commit must swap at
       its target with RESULT OK.
   * - A soft upset in shadow row 0 is corrected by a scrub read and the
       correction enters the write-back register in phase 3. An APB write of
       row 0 then reads the row in phase 3 and writes it in phase 7. The
       write-back in phase 8 puts the old row back, and the APB write is lost.
       (Decision 2)
     - 22
     - ``mem_writeback_after_rmw``: place a soft upset in a shadow row, wait
       until the next scrub of that row has been decoded, then write the row
       with a new value so that the write lands before the next phase 8. Read
       the row back, commit and compare frames. Repeat with ROW_CLEAR and
       TABLE_CLEAR with BANK instead of the write.

Checks of the model
-------------------

To see that the model can find the faults it is meant to find, we planted
faults in scratch copies of the model (not in ``dv/model``) and ran each copy.
Every fault was found.

.. list-table::
   :header-rows: 1

   * - Fault
     - Property that failed
     - Steps
   * - A correction is kept although its SRAM was written after its read was
       issued
     - no acknowledged write is lost (scrub read in phase 8, write in phase 2
       of the next crossing, the write-back in phase 8 restores the old row)
     - 21
   * - A pending write-back takes every phase 8
     - no APB transfer hangs (a stuck cell in the active bank keeps the
       register full and an APB read of the active bank never gets a turn)
     - 48
   * - An uncorrectable shadow row found while a commit is pending does not
       fail the commit
     - the pointer moves only at an armed BC0 (a burst in a shadow row is
       read before the decision point, and the swap still happens)
     - 14
   * - Decision 1 removed
     - one access a cycle per SRAM
     - 24
   * - Decision 2 removed
     - no acknowledged write is lost
     - 22
   * - Decision 3 removed
     - a matching checksum arms the commit
     - 11
