Ordering model
==============

The ordering and reservation protocol of the initiator interface is checked
with two Murphi models in ``dv/murphi``. The message model
(``cld_rob_msg.m``) follows whole packets between one initiator, the network
and a region, and checks that every AXI response has the order and the data
that AXI4 requires. The pipeline model (``cld_rob_pipe.m``) follows the reorder
buffer cycle by cycle, with its slot and entry tables, its per-ID lists, the
banked data RAM and the R engine, and checks that the tables stay consistent
and never lose or mix data. Both run under Rumur, outside CI.

Each model is a search of every reachable state at a size where requests
already collide on one address, one slot or one list. A model that found a
fault was fixed by the rule now in the initiator specification, and the
failing case was kept as a test case of the reorder buffer testbench.

Message model
-------------

The initiator has two AXI IDs and issues up to four bursts of four chunks
in all, in any order and at any time. A burst is a read or a write with one of the shapes
below. Address 0 and address 1 lie in different 128-byte blocks and decode to
access points 0 and 1, so each block is also one word of the region memory.

.. list-table:: Burst shapes
   :header-rows: 1

   * - Shape
     - Chunks
   * - single
     - one chunk to address 0 or to address 1
   * - INCR
     - two chunks, address 0 then address 1, through both access points
   * - FIXED
     - two chunks, both to address 0

The initiator splits bursts in issue order and reserves a read slot for each
read chunk, or a write entry with the first chunk of a write burst, before it
injects the chunk. It holds a write chunk while an older write chunk of the
same ID to the same block has no answer, and a read chunk while an older read
chunk of the same ID to the same bytes has no answer. The network holds any
number of packets and delivers them in any order. The region executes a
request atomically when it arrives. The reorder buffer takes every response,
releases read chunks and write responses in per-ID order, keeps the R channel
on one burst from its first beat to its last, and merges the answers of a
write burst into one B response (DECERR over SLVERR over OKAY).

Access point 1 is set by the constant ``AP1_PATH`` to be normal (0),
unroutable (1, every chunk to address 1 is answered locally with DECERR and
never injected), or failing (2, the region answers every access to address 1
with SLVERR and does not write). An INCR burst therefore mixes answers from
the network with local answers, or OKAY with SLVERR. The model is run once
for each value.

Checks
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Property
     - Check
   * - Reservation
     - Every response finds its slot or entry reserved and waiting for exactly
       that chunk. A second answer for one chunk is an error. Every injected
       chunk has exactly one packet in the network.
   * - Per-ID order
     - Read chunks leave in burst order and chunk order per ID, without
       another burst between the first and last beat. B responses leave in
       burst order per ID.
   * - Write order
     - Two write chunks of one ID to one block are executed by the region in
       program order.
   * - Read data
     - A read returns a value at least as new as every write whose OKAY
       response the master had received when it issued the read. Two reads of
       one ID to one address, including the beats of one FIXED burst, never
       return values going backwards.
   * - Error merging
     - A B response carries the most severe answer of its chunks, and each
       read beat carries its own chunk's answer.
   * - Progress
     - From every reachable state all bursts can complete. A state in which
       nothing can move before that is reported as a deadlock.

Pipeline model
--------------

The pipeline model is the reorder buffer of the initiator specification at a
small size, in single cycles. It contains:

- a read splitter that takes one burst at a time from the tile and reserves
  one slot per cycle from the free list, and a write path that opens an entry
  with the first chunk and counts the chunks of the open entry
- per-slot arrival bits, one per word, and per-ID lists of slots and of write
  entries with head, tail and next pointers
- an ejection port that accepts one response at a time and writes one word
  per cycle into the RAM bank of that word
- an R engine that reads one word per cycle from the head slot of one ID into
  an output register, waits a cycle when ejection writes the same bank, starts
  a burst only at the head of its ID, and keeps the burst until its last beat
  has left
- a B output that loads the head entry of an ID once it is closed and fully
  answered
- one tile reset, which can start in any cycle

A slot is freed, and its ID's list popped, in the cycle its last beat leaves
the output register. Allocation and the pop of one ID can fall in the same
cycle. The tile can stall R and B in any cycle, and any waiting slot or entry
can be answered in any cycle.

.. list-table:: Pipeline model sizes
   :header-rows: 1

   * - Parameter
     - Value
   * - AXI IDs
     - 2
   * - read slots
     - 3
   * - write entries
     - 2
   * - words per slot (RAM banks)
     - 2
   * - chunks per burst
     - 1 or 2
   * - bursts per run
     - 3 reads, or 1 read and 2 writes

Checks
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Property
     - Check
   * - Slot ownership
     - A freed slot is never referred to by the output register, the
       ejection port or a list. The beat in the output register still belongs
       to its slot. Every busy slot is in exactly one list.
   * - Data
     - The R engine reads a word only after its arrival bit is set, and the
       RAM word it reads was written by the chunk that owns the slot.
   * - Order
     - R beats leave in per-ID burst order, chunk order and word order, and
       two bursts never interleave. B responses leave in per-ID order.
   * - Tile reset
     - Nothing leaves while the tile is in reset, every open burst is retired
       without output, and no burst from before the reset leaves after it.
   * - Progress
     - A state in which no input changes anything before all bursts are done
       is reported as a deadlock.

Results
-------

.. list-table::
   :header-rows: 1

   * - Run
     - States
     - Time
     - Result
   * - message model, access point 1 normal
     - 1,365,181
     - 35 s
     - no error
   * - message model, access point 1 unroutable
     - 409,857
     - 11 s
     - no error
   * - message model, access point 1 failing
     - 814,385
     - 62 s
     - no error
   * - pipeline model, 3 reads
     - 312,721
     - 15 s
     - no error
   * - pipeline model, 1 read and 2 writes
     - 97,351
     - 5 s
     - no error
   * - pipeline model, 3 reads and 1 write
     - 5,138,941
     - 275 s
     - no error

Times are for the verifier on two threads of a shared machine. The last run
is close to the five-minute limit and is not part of the regular set.

Counterexamples
---------------

Every rule below was found necessary by a model. Each model has a constant
that switches the rule off, so you can reproduce its counterexample.

.. list-table::
   :header-rows: 1
   :widths: 16 44 22 18

   * - Constant
     - Failing case without the rule
     - Rule
     - Test case
   * - ``READ_HOLD``
     - A FIXED read of two beats by ID 0 meets a write to the same block.
       The region executes the second beat, then the write, then the first
       beat, so the second beat returns the older value. Two single reads of
       one flag fail the same way.
     - A read chunk waits for older same-ID read chunks to the same bytes.
     - ``rob_read_hold``, ``rob_fixed_read``
   * - ``WRITE_HOLD``
     - The two chunks of a FIXED write of ID 0 are delivered in reverse order,
       so the region keeps the first beat's data instead of the last.
     - A write chunk waits for older same-ID write chunks to the same block.
     - ``rob_write_hold``
   * - ``SPLIT_IN_ORDER``
     - With two slots and one reservation stream per ID, ID 0 issues a
       two-chunk read and ID 1 a single read, which takes the second slot.
       The R engine starts the ID 0 burst and frees its first slot, and a new
       read of ID 1 takes that slot ahead of the second chunk of ID 0. The R
       engine waits for a chunk that has no slot, and the slots of ID 1 wait
       behind the R engine.
     - Read chunks are reserved in the order their bursts arrived, across
       IDs, and a held chunk stalls the chunks behind it.
     - ``rob_slot_order``
   * - ``CUT_UNLOCK``
     - A tile reset cuts a two-chunk read of ID 1 after its first chunk,
       while the last beat of that chunk is in the output register or
       leaving it. The R engine stays on the cut burst, whose next chunk will
       never come, and a read of ID 0 is never retired, so the port does not
       open again.
     - During a tile reset the R engine leaves a burst whose ID has no slot
       left. The initiator specification goes further and ignores burst
       boundaries for the whole flush, which also removes the case.
     - ``rob_flush_cut``
   * - ``LIST_BYPASS``
     - The only slot of ID 0 sends its last beat in the cycle a new chunk of
       ID 0 reserves a slot. The append links the new slot behind the old
       tail, and the pop then marks the list empty, so the new chunk is lost
       and its burst never completes.
     - A pop of a one-element list in the cycle of an append leaves the new
       slot as head and tail. The write lists follow the same rule.
     - ``rob_list_same_cycle``

The test cases are in ``dv/tests/cases``. Each is a short list of
reservations, answers and stalls for the reorder buffer testbench
(``dv/rob``), which predicts the outputs from its own model. A read chunk in
a case is a full block of eight 16-byte beats. The commands are:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Command
     - Action
   * - ``rd NAME ID FIRST LAST``
     - Reserve a read chunk and wait for the handshake. ``local SLVERR`` or
       ``local DECERR`` at the end makes it a local answer.
   * - ``wr NAME ID FIRST LAST``
     - Reserve a write chunk, with the same ``local`` option.
   * - ``fill COUNT ID``
     - Reserve that many single-chunk reads of one ID.
   * - ``fill_wr COUNT ID``
     - Reserve that many single-chunk writes of one ID.
   * - ``ans NAME RESP``
     - Send the answer of a named chunk, with every word or the B set to
       ``OKAY`` or to an error.
   * - ``ans_all RESP``
     - Send every answer still owed.
   * - ``rready V``, ``bready V``
     - Hold the R or B ready at 0 or 1.
   * - ``at_leave NAME``
     - Hold the output until the last entry (or B) of the named chunk waits
       there, and let it leave in the cycle of the next command.
   * - ``flush 1``, ``flush 0``
     - Start a flush with a cut, or end it once the unit is empty.
   * - ``wait N``
     - Wait N cycles.
   * - ``reuse NEW OLD``
     - Check that chunk NEW took the slot or entry of chunk OLD in the cycle
       after the last R entry or the B of OLD left.
   * - ``drain``
     - Send every owed answer and wait until everything has left.

Decisions
---------

The models had to fix several points that the architecture leaves open:

- A chunk is answered when its response reaches the reorder buffer, not when
  its data leaves to the tile. The hold rules wait for that answer.
- A read "after" a write means after the master received the write's OKAY B
  response. Reads and writes in flight together are unordered, as in AXI4.
- A write that the region answers with SLVERR changes nothing. A master that
  sees SLVERR or DECERR in a B response may not assume any part of the burst
  was written.
- A chunk answered locally takes a slot or an entry chunk like any other, so
  it keeps its place in per-ID order, and it is never injected.
- Reads are reserved one chunk at a time in arrival order across IDs. A
  read chunk held by the read rule also holds every later read chunk, of any
  ID. If a later chunk could pass it, the slot deadlock above returns.
- Writes reserve one entry per burst with the first chunk.
- A slot is freed in the cycle its last beat leaves the output register, and
  is free for a new reservation in the next cycle. The reuse rule below
  states this for the RTL.
- During a tile reset every output is taken at once and discarded.

Slot and entry reuse
--------------------

A read slot is busy from the cycle it is reserved until the R entry with the
last beat of its chunk leaves the reorder buffer, which is the cycle in which
``r_valid_o`` and ``r_ready_i`` are both high for that entry. During a flush
the entry is discarded instead, and the slot is released in that cycle. You
can reserve the slot again from the next cycle. Entries that wait in the read
engine or in its three-entry output queue keep their slot busy, although
their data has already been read from the RAM.

A write entry is busy from the reservation of the first chunk of its burst
until its B response leaves, which is the cycle in which ``b_valid_o`` and
``b_ready_i`` are both high. During a flush the response is discarded
instead, in the cycle it is picked, or in the first cycle of the flush if it
was already waiting at the output. You can reserve the entry again from the
next cycle.

Two assertions check the rule. The read engine checks that no reservation
takes a slot that is still being read or has an entry in the output queue,
and ``cld_ni_rob`` checks that no reservation takes the entry of a B response
that is presented or being picked. The test case ``rob_slot_reuse`` keeps
every other slot and entry busy and holds the last R entries of one chunk,
and then the B of one burst, at the output while a new reservation is offered
in every cycle. It checks that the reservation takes the released slot or
entry in the cycle right after the output handshake.

What the models leave out
-------------------------

The models are cut down to finish in five minutes each, and they leave out
the following:

- bursts longer than two chunks, and more than four bursts or four chunks
  in one message run
- read and write bursts together in one regular pipeline run beyond one read
  and two writes
- four words per slot (the pipeline model has two) and the packing of two
  tile beats into one R entry
- the read engine's output queue (the model has one output register) and
  the pop of an ID's list, which the RTL makes when the read engine takes a
  chunk and not when the chunk's last beat leaves
- interleaving of two response packets on different response VCs at
  ejection (each response is taken whole before the next)
- the drain bit, the token bucket, express traffic and the latency monitors
- network reset, which clears the reorder buffer as a whole
- byte ranges inside a block (each block is one word, so a block and its
  bytes coincide in the hold rules)
- the tile side and its clock crossings

Running the models
------------------

You need the Rumur model checker and a C compiler. From the repository root,
each model is generated, compiled and run as follows (shown for the message
model):

.. code-block:: sh

   mkdir -p build/murphi
   rumur --threads 2 --deadlock-detection stuck \
       --output build/murphi/cld_rob_msg.c dv/murphi/cld_rob_msg.m
   gcc -O2 -mcx16 -o build/murphi/cld_rob_msg build/murphi/cld_rob_msg.c -lpthread
   build/murphi/cld_rob_msg

The message model is run three times, with ``AP1_PATH`` set to 0, 1 and 2.
The pipeline model uses ``--deadlock-detection stuttering``, because one of
its clock inputs always leaves an idle state unchanged. It is run twice, once
as written (three reads) and once with ``READ_LIMIT`` set to 1 and
``WRITE_LIMIT`` set to 2. A run passes when the verifier prints
``No error found`` and exits with status 0.
