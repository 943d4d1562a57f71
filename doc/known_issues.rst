.. ============================================================================
.. known_issues.rst
.. Lisburn-HN known issues
.. ============================================================================

#######################
Lisburn-HN Known Issues
#######################

The known issues of the current tree are given in the following table. A
release has every feature built and no known data corruption or hang.

.. list-table::
   :header-rows: 1
   :widths: 6 38 56

   * - No.
     - Issue
     - Reason
   * - 1
     - Atomics unit not built
     - Built after the slice's coherence units, as the build order requires.
   * - 2
     - I/O coherence port not built
     - Built after the slice's coherence units, as the build order requires.
   * - 3
     - Maintenance engine not built
     - Built after the slice's coherence units, as the build order requires.
       The rules for CLEAN and CLEAN_INV and for done after the write drain
       are specified but not implemented.
   * - 4
     - Formal proofs not run
     - They start once every unit runs at the top level.
   * - 5
     - Line, branch and functional coverage not measured
     - It starts once every unit runs at the top level.
   * - 6
     - Mutant table not drawn
     - Each unit's share joins when its own tests first pass.
   * - 7
     - The four targets not yet measured
     - The tests that measure them (lat_slc_hit, lat_forward, bw_slc_hit,
       fair_one_line) have not been written yet.
   * - 8
     - Owner data can lose to an earlier memory fill under WR_UNIQUE_PTL
       and ATOMIC on a line in SF state U (rows W4 and A4)
     - Found by reasoning, not by a test. If the slice reads memory before
       the INV_DATA answer arrives, the line buffer's fill rule keeps the
       first fill and would drop the owner's newer data. The base must be
       taken from memory only after the owner has answered without data.
   * - 9
     - A WB_CLEAN or EVICT from the owner of an O line is not reported as a
       protocol error
     - The home answers it as a WB_DIRTY so that no dirty data is lost, and
       the requester model checks the obligation instead.
