Known issues
============

Each line names a missing feature, a failing test or a missed target, with
its reason. Tests listed here run in ``make test`` and are counted, but do
not fail the build.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - performance counters unit test
     - the counters are checked only at the top level
