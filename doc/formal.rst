Formal proofs
=============

We prove with SymbiYosys the properties that random simulation reaches least
easily: the order of entries, that nothing is lost or handed out twice, the
bound on reads in flight and progress within a bound. Each proof runs on a
harness in ``formal/`` that instantiates the block on its own ports, drives
it with free inputs under a few assumptions and checks it against a reference
model of its own. Yosys reads the sources with its built-in slang front end,
and each property is written as a clocked ``assert property`` of a single
expression, because the proof flow does not read implications or sequences.
The same rules also stand as concurrent assertions in the bound checkers, so
that the unit tests run them under both simulators.

``make formal`` runs every proof, two at a time, and fails when any of them
ends in anything but a pass. A failed, timed-out or undecided proof, or a
cover statement that is not reached, is a failure. The logs and
counterexample traces are placed in ``build/formal``.

Proofs
------

.. list-table::
   :header-rows: 1
   :widths: 22 40 20 18

   * - proof
     - properties
     - mode and depth
     - sizes
   * - ``fifo`` (common FIFO)
     - The count equals pushes less pops and never passes the depth. Ready
       and valid follow the count. One entry, chosen freely at its push,
       keeps its value and reaches the head after exactly the entries ahead
       of it, so entries are neither lost, duplicated nor reordered.
     - prove, abc pdr (unbounded)
     - 8 bits wide, depths 2 and 4
   * - ``csr_mem`` (CSR read arbiter)
     - At most one reader is accepted a cycle, only a requesting one, and none
       during a flush. Reads granted and not answered, and reads accepted and
       not yet granted, stay within the bound. One chosen read goes out with
       its own address, and its response reaches its own reader only, or no
       reader when a flush came after it. No response appears without a read
       data valid.
     - prove, abc pdr (unbounded)
     - five readers, two reads in flight
   * - ``csr_cursor`` row, index and value tasks
     - The position equals the number of non-empty chunks handed out since
       the mode write, so it never falls and steps by one per pop at most.
       A chunk is handed out only on a pop while ready. Every non-empty chunk
       lies inside the walk, and the index and value chunks carry 32 lanes
       until the last one, which carries the rest. A ready pop that returns
       the empty chunk comes only after the last chunk. These counts use the
       walk cut at the first failing row, so the error stops emission there.
       A finished cursor reports an error exactly when a row of the walk
       fails.
     - bmc, depth 14
     - two rows in flight, four words buffered, eight reads in flight
   * - ``csr_cursor`` progress tasks (row, index)
     - With pops always offered and a memory that accepts every read and
       answers it in the next cycle, a queue with chunks left hands one out
       within 16 cycles of the start of the walk or of its last chunk.
     - bmc, depth 24
     - as above
   * - ``csr_cursor`` cover tasks (row, index)
     - A second chunk is handed out, a two-chunk walk runs out, and a walk
       cut by an error hands out its second chunk.
     - cover, depth 16
     - as above
   * - ``csr_engine`` (whole CSR engine)
     - The reads in flight on the vector-memory port never pass the bound. The
       positions read through configuration group 7 follow the model above.
       The error interrupt needs a failing row, and an ended walk reports
       exactly whether one was found.
     - bmc, depth 22
     - two rows in flight, four words buffered, four reads in flight
