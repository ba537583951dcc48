Merzig-BDT design description
=============================

The block is one fixed-latency pipeline on a single 360 MHz clock. A crossing enters as 48
link frames of nine words and leaves as two output frames of nine words. Every stage
carries a valid bit and the 12-bit crossing tag, and there is no backpressure, so the
latency cannot depend on occupancy, lane mask or model.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Role
   * - ``mzg_top``
     - connects the units, the reset synchronizer and the register file
   * - ``mzg_control``
     - phase, crossing and orbit counters, fast-command decode, re-timing and the tag
       checker
   * - ``mzg_link_rx``
     - per-lane framing, crossing-seeded CRC-16 one word a cycle, verdict, class, and the
       lock and skew state of each lane
   * - ``mzg_aligner``
     - small per-lane delay lines, lockstep release at phase A+j+R, lane masks
   * - ``mzg_calib``
     - ET bin, factor table in flops, rounded and saturated product, table window
   * - ``mzg_cluster``
     - grid assembly, gate, local maxima, block winners, all-pairs rank, top nine per
       quadrant
   * - ``mzg_feature``
     - four lanes, 5x5 window select, sums, reciprocal with one Newton-Raphson step, 16
       features
   * - ``mzg_model_store``
     - two flop banks, register window, CRC-32 seal check, swap and cancel, drain lock
   * - ``mzg_tree_engine``
     - four instances, 992 comparators behind feature selects, leaf select, adder tree,
       working points
   * - ``mzg_sorter``
     - running top 12 of passing candidates over the nine cycles of a crossing
   * - ``mzg_energy_sums``, ``mzg_cordic``
     - total ET, HT, phi-column vector sum and the vectoring CORDIC
   * - ``mzg_out_framer``
     - two output lanes with crossing-seeded CRC-16
   * - ``mzg_regfile``, ``mzg_counters``
     - APB4 register file, windows to the units, per-lane error counters

Latency
-------

All balancing comes from ``mzg_cfg_t`` in ``mzg_pkg``. Each unit implements exactly the
stage count of its field, and the package functions derive the release offset, the cluster
event time, the latency L, the anchor D, the energy-sum balancing delay and the model
drain time. An elaboration-time check in ``mzg_top`` stops the build when L exceeds 54.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Step (default configuration)
     - Cycles
     - Cumulative from the last input word
   * - receiver verdict and release register (R)
     - 4
     - 4
   * - calibration
     - 3
     - 7
   * - gate, local maxima, rank and select
     - 6
     - 13
   * - nine slots of a quadrant
     - 8
     - 21
   * - feature builder
     - 16
     - 37
   * - tree engines
     - 8
     - 45
   * - sorter merge and output
     - 3
     - 48
   * - output framer
     - 2
     - 50

The energy sums start at the cluster event and are delayed to meet the sorted list, so
they add nothing to L.

Model banks
-----------

Both banks are flops because every node reads its threshold every cycle. A crossing's bank
select is latched when its first candidate enters the engines and travels with it, so every
stage that reads the model uses the select of the crossing it holds. The engines register
each candidate before they use it, and the store drives the select straight from its active
bank register. A swap that fires on a crossing's first candidate has turned that register by
the time the candidate leaves the input register, so the select reaches the engines one
cycle after the candidate and still from a flop. After a swap the old bank stays
write-locked for the drain time, which covers every crossing still in the engines.

Timing between units
--------------------

The block is laid out unit by unit, and each unit is timed alone from the one SDC. That SDC
assumes 30% of the period (833 ps) before every data input and keeps 30% after every output,
so a path between two units holds only if the driving unit's output arrives within that 30%.
We keep to one rule for this: every unit output leaves from a flop, or from a flop through a
few gates, and never from an input of the same unit. The layout report of ``make pnr`` times
every output port of a unit at the slow corner and fails the unit when one arrives later than
30% of the period. A register added to meet the rule on the latency path is counted in the
stage field of its unit in ``mzg_cfg_t``.

For hold, the earliest input is taken at 15% of the period. The driving flops hang on the
same clock tree as the receiving ones, so both see about the same insertion delay, which the
unit layout counts only on the receiving side.

Design rules
------------

- One clock and one asynchronous active-low reset, released through ``mzg_reset_sync``.
- Memories sit behind ``mzg_ram_sp``. Arrays over 4,096 bits map to the ASAP7 2048x39
  macro, smaller ones stay in flops.
- Request and response payloads of every unit are type parameters, defaulting to the
  structs of ``mzg_pkg``.
- Every module ends with its concurrent assertions.
