Known issues
============

Every failing test, missed target and missing feature is listed here with its reason.
The test flow still runs a listed test and reports it, but its failure does not fail
the run. A listed test that passes is reported so that its row can be removed.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test or item
     - Reason
   * - Units not yet built
     - The address generation, disambiguation, memory dependence predictor, replay,
       store buffer and L1 data cache units have no RTL yet, so the top level does
       not carry loads and stores.
