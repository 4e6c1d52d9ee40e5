Known issues
============

This is the one list of failing tests, missed targets, features not yet built
and known weaknesses. A test named here as ``units/NAME`` or ``top/NAME`` still
runs in ``make test``, and its failure is reported but does not fail the run.

Failing tests
-------------

.. list-table::
   :header-rows: 1

   * - Test
     - Reason
   * - ``formal/seq_slots``
     - The sequencer's 16-entry order queue has no full check. With all six
       slots held and the drain stalled, each dropped block after a flush
       adds a record, and ten such records overwrite the oldest entry. The
       bounded proof (20 cycles) finds it. Not yet fixed in the RTL.

Missed targets
--------------

.. list-table::
   :header-rows: 1

   * - Target
     - Measured
     - Reason
   * - Drain at one beat per cycle
     - 2,422 beats in 2,464 cycles (``make test-unit-out``)
     - The drain reads one 16-byte word per cycle and a row holds 173 user
       bytes in 11 words. Full rate would need a buffer of about 42 beats.

   * - Clock of 450 MHz after synthesis of the whole design
     - Worst setup slack -183 ps before buffering (``make synth``), the
       synthesis tool's layout estimate meets 2,222 ps with 2 ps to spare
     - The worst path is a high-fan-out net in the sequencer's status
       hand-off, which buffering in layout is expected to repair. No layout
       of the whole design has been run, so this is not yet shown.

Features not built
------------------

.. list-table::
   :header-rows: 1

   * - Feature
     - State
   * - Write path: encoder (sam_enc), track distributor and verify checker
       (sam_fmt), rewrite queue
     - Not built. The ``vfy``, ``hin`` and ``wr`` ports are held idle and
       MODE = write accepts no host data. Design review DR6 and DR11 are
       open with it.
   * - Rewritten rows on read (interface specification, Rewritten rows)
     - Not built. Late rows are discarded. Design review R3.

Weaknesses
----------

.. list-table::
   :header-rows: 1

   * - Weakness
     - Detail
   * - Wrong bytes reported clean at eps = 32
     - With four dead tracks the column code has no check left, so a live row
       with two flipped bits that the row code miscorrects past the filter is
       reported clean with wrong bytes. On the throughput channel (four dead
       tracks and one flipped bit per eight live rows) the reference model
       shows this for about 6% of blocks and ``make test-top-throughput``
       saw 7 of 64. This is a limit of the code, stated in the algorithm
       specification, and the RTL matches the model block for block.

Checks outside CI or incomplete
-------------------------------

.. list-table::
   :header-rows: 1

   * - Check
     - State
   * - Mutants
     - ``make mutants`` runs in CI over the ten read-path units and fails
       today. The last run killed 27 of the 30 rows. M12 (register read of an
       unmapped address) and M19 (syndrome store update flag) survive until
       the register and syndrome unit tests check those cases. M17 (buffer
       drain word default) survives and is waived, because no legal request
       reaches the default: ``make mutant-equiv-M17`` proves the mutant
       equal to the product for requests that keep the buffer's port rules.
   * - Mutant run time
     - The last run, with an empty compiler cache, took 478 s on 8 workers
       and 30 minutes of CPU time, on a machine that other builds loaded to
       a load average near 25. From the CPU time, an idle machine should
       take about 4 to 5 minutes on 8 cores and about 15 on 2. This is an
       estimate, not a measurement on an idle machine.
   * - Formal
     - ``make formal`` runs five proofs. Only the solver handshake is
       unbounded. Induction and PDR did not close for the syndrome update
       and descriptor queue proofs within 5 minutes, so they are bounded at 9
       and 24 cycles, and the queue bound does not reach a full queue or the
       pointer wrap. The simulation form of the syndrome update property
       (``formal/sam_csyn_flow_checker.sv``) is in no file list yet.
       Progress within a bound has no proof.
   * - Formal run time
     - ``make formal`` took 7 min 49 s and 13 min 56 s in two runs with the
       proofs side by side on the loaded machine, over the 5 minutes aimed
       at. The buffer correction
       proof (bounded at 12 cycles) takes almost all of it, the two new
       proofs under a minute together, and the M17 equivalence about 15 s.
   * - Lint
     - ``make lint`` fails on 32 unused-signal warnings of Verilator, all on
       members of ``rtl/if`` that only the write path and the re-decode will
       drive (``sam_cfg_if``, ``sam_slot_if``, ``sam_stat_if``,
       ``sam_synpass_if``). slang passes.
   * - Layout and equivalence
     - ``make pnr`` lays out each unit from one config and SDC, outside CI.
       All ten units routed with no DRC error and were proved equal to their
       RTL. No layout of the whole design, and no gate-level run of the
       synthesized netlist from X, has been done.

