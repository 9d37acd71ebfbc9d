Known issues
============

This page lists the tests that fail, the targets that are missed and the features that are not built
yet, one line each with its reason. Work can land with entries here, but a release has all its
features and no known data corruption or hang.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Item
     - Reason
