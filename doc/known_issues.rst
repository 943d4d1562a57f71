.. ============================================================================
.. known_issues.rst
.. Lisburn-HN known issues
.. ============================================================================

#######################
Lisburn-HN Known Issues
#######################

.. sectnum::

=============
Present state
=============

Every unit of the architecture is built and runs at the top level, the
maintenance walk engine and far atomics included. Every unit's own tests
pass in both simulators, and the whole design passes ``make lint``,
``make elab`` and ``make formal``. The top-level tests that still fail are
marked ``known`` in ``dv/top/tests.txt`` and are listed below with their
reason. Issue 1 answers a write with a false error and poisons its data, and
issue 4 is a missed clock, so the tree is not releasable.

==========
Known list
==========

The known issues are given in the following table, one line and a reason
each.

.. list-table::
   :header-rows: 1
   :widths: 5 40 55

   * - No.
     - Issue
     - Reason
   * - 1
     - A partial write over a unique owner (row W4) reads its base beside
       INV_DATA, so a memory read error answers ERROR and poisons words even
       when the owner supplied the data
     - The protocol models' decision that the SLC or memory is read only
       after a silent owner has answered is followed by ATOMIC (rows A3 and
       A4) but not yet by WR_UNIQUE_PTL. rand_errors fails on it.
   * - 2
     - dr4_wb_victim_same_set fails with "no dirty victim reached memory"
     - Its stimulus never holds more than about 7 lines of the set in the
       SLC, so every fill finds an empty way and no dirty victim exists. The
       test must be rewritten to fill the set.
   * - 3
     - One atomic on a line whose memory read failed on one beat only
       poisons only its own word
     - The memory unit poisons the failed beat only, and the reference model
       expects every word of the line poisoned. The testbench's memory model
       always fails both beats, so no top-level test sees this. The poison
       of an atomic's operand beat is ignored.
   * - 4
     - The full top misses 480 MHz at the slow corner by 222 ps
     - Measured by ``make synth`` (estimate after buffering). The worst
       paths run from the tracker's allocation state through the issue pick
       to the pass register in every slice (128 to 222 ps), from the
       pipeline's P2 valid to the pass register (130 ps), from the pipeline's
       P4 to the slice's event output (106 ps), and through the tracker's
       link FIFO (23 ps). The issue pick and the event output were
       registered after that run, and ``make synth`` has not been run again.
       The maintenance walk's candidate pick has not been timed.
   * - 5
     - The tracker alone does not route
     - ``make pnr TOP=lhn_tracker`` ended with 1,988 router DRC violations
       in the channels between its 28 register-file macros. Not run again.
   * - 6
     - Line and branch coverage is under its target and is not run in CI
     - ``make coverage`` over the unit test lists gave 87.9% of lines and
       90.7% of branches. The top-level testbench has not been measured with
       coverage, and the test plan's cover points are not yet collected.
   * - 7
     - The formal jobs cover three small units only
     - ``make formal`` proves the FIFO, the age arbiter and the requester
       port's credits. Exclusive ownership, the pass-hazard rule and
       progress of the tracker are checked in simulation only.
   * - 8
     - The time of ``.ci/run`` on 2 cores is estimated, not measured
     - A run pinned to 2 cores of a loaded machine reached the top-level
       Verilator build's limit. From CPU times the run is estimated at about
       26 minutes on 2 idle cores. A whole run on 8 cores, shared with other
       work, took 1,247 s (84 minutes of CPU time).
   * - 9
     - Walk passes of the maintenance engine are not in the issue pick's
       history of recent passes
     - Found by reasoning. It is safe while a walk pass writes no array and
       the walk holds back lookups of its sets, which holds today, but no
       assertion ties the two.
   * - 10
     - Several ways or words in error in one read count as one event
     - The pipeline reports one SF and one tag record per pass, and the data
       array one record per beat. Found by reading the RTL.
   * - 11
     - lat_forward meets its 8-cycle limit with no margin
     - The registered fabric outputs added one cycle. It measured 8 cycles
       port to port.
   * - 12
     - A maintenance walk visits every set index even for a small range,
       and a held group waits for the requests that already looked up in it
     - A requester that never sends COMP_ACK would therefore stall the walk
       and the lookups of that group. Found by reasoning.
   * - 13
     - A READ_ONCE entry is freed before its data array beats leave, so
       those beats carry the HTID of an entry that may already be reused
     - The slice DAT out checker keys beat order on target port and
       transaction ID for this reason. Found while tracing I/O reads. No
       fault was seen from it.
   * - 14
     - The testbench leaves some RAS fields unchecked
     - The WAY field of a capture is not checked, syndromes are checked
       only for being nonzero, rand_errors does not check that each
       injection was logged, and the reference model does not model fatal
       SF or tag errors, so those tests reset the block afterwards.
