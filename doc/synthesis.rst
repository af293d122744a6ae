Unit synthesis
==============

The equalizer, the sequence detector and the decoder hold the longest paths of
the lane, so each is synthesized on its own on ASAP7 and timed at the slow
corner before any layout exists. Each unit is cut to a reduced size by its
own parameters or by a small harness, and the cut keeps the logic depth of the
full unit.
The files are in ``syn/``: one flow configuration selected by ``UNIT``, one
constraint file, the pre-placement timing script and two harness modules.

Flow
----

Synthesis is the stock OpenROAD flow for the ASAP7 platform, called with
``syn/config.mk``. The slang frontend reads the package, the unit's file list
(``-F``) and the harness with ``SYNTHESIS`` defined, so the assertion macros
expand to nothing. Yosys runs its coarse passes without its own ABC call, and
the flow's ABC speed script maps the design to the RVT cells of the slow
(WC) libraries with the clock period as its delay target. The platform's adder
map is left empty. ``CORNERS`` names WC and BC for the later layout steps.

The netlist is then timed by OpenSTA with the WC libraries only. The clock is
ideal and there is no wire load, so a net sees only the pin capacitance of its
loads. Wire delay in the placed block will take from the slack below.

.. list-table:: Constraints (``syn/avr_units.sdc``)
   :header-rows: 1

   * - Item
     - Value
   * - Clock ``clk_i``
     - 3,012 ps (332.03 MHz)
   * - Input delay on data ports, maximum and minimum
     - 602 ps and 30 ps
   * - Output delay, maximum and minimum
     - 602 ps and 0 ps
   * - Reset ports (``*rst_n*``)
     - false path, since they have no buffer tree before placement

Every unit input in the lane is driven by a flop of the unit before it, and
the 602 ps (a fifth of the period) covers that flop, the wire and any logic
ahead of the port.

Running it
----------

``FLOW_HOME`` must point at the flow scripts. ``make -f syn/Makefile
synth-units`` runs the five units one after another and prints one line per
unit. Each unit also has its own target (``synth-ffe_slice``,
``synth-mlsd_stage``, ``synth-mlsd_pair``, ``synth-mlsd_block``,
``synth-chase``). Results go to
``build/syn`` unless ``SYN_BUILD`` names another folder, and ``RTL_DIR``
selects another RTL tree.

.. list-table:: Make variables
   :header-rows: 1

   * - Variable
     - Default
     - Meaning
   * - ``NUM_CORES``
     - ``nproc``, at most 3
     - Threads given to the flow
   * - ``MLSD_PAIR``
     - 11
     - ``Pair`` parameter of the detector stage
   * - ``CHASE_TEST_BITS``
     - 2
     - ``TestBits`` of the decoder lane (the product uses 3)

Per unit, the flow leaves ``synth_stat.txt`` (cells and area),
``pre_place_timing.rpt`` (the five worst endpoints in full, TNS and WNS),
``pre_place_groups.txt`` (worst slack into each register group) and
``pre_place_summary.txt`` in ``reports/asap7/<unit>/base``.

What is synthesized
-------------------

.. list-table::
   :header-rows: 1

   * - Unit
     - Top
     - Content
   * - ``ffe_slice``
     - ``avr_syn_ffe_slice``
     - ``avr_ffe`` of the large build with only output symbol 159 used, so
       synthesis keeps both coefficient banks, the 24 products and the 24-tap
       sum, round and saturation of that one symbol. A second
       ``avr_ffe_slicer`` with 160 symbols takes that symbol on every input.
       Synthesis merges the identical per-symbol comparators, and one full
       eight-level prefix path with its carry resolution remains.
   * - ``mlsd_stage``
     - ``avr_syn_mlsd_stage``
     - One ``avr_mlsd_stage`` with ``Pair`` = 11 (14 earlier slots, the
       middle and the end symbol kept), behind launch flops that stand in for
       the pair unit and the previous stage.
   * - ``mlsd_pair``
     - ``avr_mlsd_pair``
     - One pair unit: branch metrics of two steps and the two-step merge over
       the middle state.
   * - ``mlsd_block``
     - ``avr_mlsd_block``
     - One whole detector block, 16 pair units and 16 stages, flattened and
       synthesized without resource sharing.
   * - ``chase``
     - ``avr_chase``
     - One decoder lane with ``TestBits`` = 2 (four test patterns) and, in a
       second run, ``TestBits`` = 1.

The slicer share of ``ffe_slice`` has the logic depth of the real slicer but
not its area, because the 160 copies of the per-symbol comparators are merged
into one.

Results
-------

The detector RTL uses ``$onehot``, which the slang frontend of Yosys rejects.
The three detector rows were therefore synthesized from a copy of the RTL in
which every ``$onehot(x)`` is written as ``(x != 0) && ((x & (x - 1)) == 0)``,
which has the same value.

Slack is the worst setup slack at 3,012 ps at the slow corner before
placement. The register-to-register column leaves out paths that start at an
input port.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um2)
     - Worst slack
     - Worst path
     - Worst register-to-register slack and path
     - Target
   * - ``ffe_slice``
     - 20,058
     - 2,511
     - +870 ps
     - ``target_i`` to the slicer output register
     - +1,324 ps, product register to the equalized sample register (24-tap
       sum, round and saturate)
     - ``synth-ffe_slice``
   * - ``mlsd_stage``
     - 14,910
     - 2,054
     - +1,423 ps
     - path metric launch flop to a survivor reliability flop
     - same path
     - ``synth-mlsd_stage``
   * - ``mlsd_pair``
     - 31,864
     - 3,737
     - +1,280 ps
     - ``sample_i`` to a branch metric register (subtract, magnitude, clip,
       square)
     - +1,731 ps, branch metric register to the two-step merge register
     - ``synth-mlsd_pair``
   * - ``mlsd_block``
     - 470,479
     - 55,206
     - +1,009 ps
     - ``sample_i`` to a branch metric register of pair unit 14
     - +1,413 ps, path metric of stage 14 to a survivor reliability of stage 15
     - ``synth-mlsd_block``
   * - ``chase``, ``TestBits`` = 2
     - 42,323
     - 6,538
     - +1,306 ps
     - ``cw_i`` reliabilities to the group register of the least-reliable-bit
       tree (first half)
     - +1,687 ps, group register to the least-reliable-bit list (second half
       of the tree)
     - ``synth-chase CHASE_TEST_BITS=2``
   * - ``chase``, ``TestBits`` = 1
     - 18,006
     - 2,646
     - +1,499 ps
     - ``cw_i`` reliabilities to the group index register
     - +2,044 ps, group register to the least reliable bit index
     - ``synth-chase CHASE_TEST_BITS=1``

No path misses. The block's register-to-register slack matches the stage
harness within 10 ps. One detector block takes about 470,000 cells, more than
ten times the 40,000 cells that one layout run can take, and one pair unit
alone takes 31,864. The block's synthesis ran for an hour with a peak of
5.3 GB. In the detector stage the worst path runs through the add,
the pairwise modulo compares, the rank pick and the selection of the
competitor's reliability into the soft update of a survivor bit. In the
decoder the selection stage, from the weight registers to the chosen pattern
and its error positions, has +1,916 ps with four patterns.

Not run
-------

- Placement, clock tree, routing and the timing that follows them, so no wire
  delay, clock skew or reset timing is in these numbers.
- Timing at the fast (BC) corner and hold checks.
- The decoder lane with ``TestBits`` = 3. Four patterns already give 42,323
  cells, above the 40,000-cell size for one run.
- The whole equalizer in either build and the whole detector.
- The detector block with resource sharing. It was stopped after 12 minutes
  flat and after 30 minutes with the pair and stage modules kept, both times
  still in the sharing pass.
