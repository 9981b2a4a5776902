Known issues
============

Every failing test, missed target and feature not yet built is listed here
with its reason.

.. list-table::
   :header-rows: 1

   * - Item
     - Kind
     - Reason
   * - Training array, state store, steering generator, weight solver
     - Not built
     - The adaptive core follows the main path.
   * - Spectrum scan, AXI4 writer, job scheduler
     - Not built
     - The AXI4 master ports exist and stay idle.
   * - Coverage, formal and mutant targets
     - Not built
     - They join CI once every unit runs at the top level.
