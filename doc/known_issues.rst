Known issues
============

Each line names a missed target, a feature not yet built, or a test that
fails, with its reason. A failing test is listed by its name in double
backquotes (module and test), and the test runner reports it without failing
the run.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
