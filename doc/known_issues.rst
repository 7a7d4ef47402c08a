Known issues
============

Each line is a feature not built yet, a failing test, a missed target or a weakness, with
its reason. A release has every feature and no known data corruption or hang.

Features not built yet
----------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason and state
   * - Redundancy analyzer, repair chain, fuse controller
     - Not built. ``mem_spare_row_en`` and ``mem_spare_col_en`` are driven low, the eFuse
       requests stay low, and every wrapper reports its repair as loaded, so
       ``func_stall`` has no repair term yet.
   * - Safety build (``gmb_top_safety``): APB4 port, power-up self-test, online
       transparent test, ``safety_error``, ``win_req`` and ``win_gnt``
     - Not built. Only the production build exists. The specification fixes their rules.
   * - Power-up start rank
     - The table generator numbers the rank in table order. The rank computed by
       simulating the start rule comes with the power-up run.
