Unit synthesis
==============

The equalizer, the sequence detector and the decoder hold the longest paths of
the lane, so each is synthesized on its own on ASAP7 and timed at the slow
corner before any layout exists. Each unit is cut to a reduced size by its
own parameters or by a small harness, and the cut keeps the logic depth of the
full unit.
The whole large build is also synthesized in one run with its hierarchy
kept. The files are in ``syn/``: one flow configuration selected by
``UNIT``, one constraint file, two pre-placement timing scripts, two harness
modules and the script that sums the whole-build figures per unit.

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
``synth-chase``). ``make -f syn/Makefile synth`` synthesizes the whole large
build (``UNIT`` = ``rxdsp``) and ``synth-small`` the small build
(``rxdsp_small``). Results go to ``build/syn`` unless
``SYN_BUILD`` names another folder, and ``RTL_DIR`` selects another RTL
tree.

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
   * - ``rxdsp``
     - ``avr_rxdsp``
     - The whole lane in the large build. ``SYNTH_HIERARCHICAL`` keeps every
       module, and ``syn/dedup_rtlil.py`` merges the identical modules that
       the frontend makes per instance, so each unique module is synthesized
       and mapped once. Resource sharing is skipped as for the block.
   * - ``rxdsp_small``
     - ``avr_rxdsp``
     - The same for the small build (``BUILD`` = ``BUILD_SMALL``).

For ``rxdsp``, ``syn/whole_sta.tcl`` times the hierarchical netlist with the
same constraints and writes the worst setup slack into the registers of each
top-level instance and into the output ports. ``syn/whole_report.py`` then
sums the cells and area of every top-level instance over its submodules from
the Yosys statistics and prints one line per unit, the total and the worst
path (``whole_summary.txt``). The reset synchronizers are inside the lane.
Their outputs have no buffer tree before placement either, so recovery and
removal checks are switched off and only data pins are timed.

The slicer share of ``ffe_slice`` has the logic depth of the real slicer but
not its area, because the 160 copies of the per-symbol comparators are merged
into one.

Results
-------

Slack is the worst setup slack at 3,012 ps at the slow corner before
placement. The register-to-register column leaves out paths that start at an
input port. The three detector rows come from the detector RTL as it stands,
the equalizer and decoder rows from earlier runs that were not repeated with
it.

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
     - 11,483
     - 1,555
     - +1,391 ps
     - path metric launch flop to a survivor reliability flop
     - same path
     - ``synth-mlsd_stage``
   * - ``mlsd_pair``
     - 11,383
     - 1,398
     - +1,491 ps
     - ``sample_i`` to a branch metric register (subtract, magnitude, clip,
       square)
     - +1,829 ps, branch metric register to the two-step merge register
     - ``synth-mlsd_pair``
   * - ``mlsd_block``
     - 221,660
     - 27,015
     - +1,201 ps
     - ``sample_i`` to a branch metric register of pair unit 10
     - +1,308 ps, path metric of stage 10 to a survivor reliability of stage 11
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

No path misses. One detector block takes 221,660 cells, below the 250,000
that a block may take at 3,012 ps, against 470,479 in the first build. The
saving comes from the arithmetic in ``mlsd.rst``: distances clipped at 39,
branch metrics of 6 bits, two-step metrics of 7 bits and path metrics of
9 bits, one scaled difference per selection instead of one per candidate
pair, and expected values clamped to 9 bits. The block holds 11,733 flops
and 15,285 buffers. Its synthesis took about 70 minutes on a machine shared
with other runs. A block is still more than five times the 40,000 cells of
one layout run. The worst register-to-register path of the detector ends at a
survivor reliability. Between those registers the stage holds the add, the
pairwise modulo compares, the rank pick, the selection of the winner and its
competitor, the subtraction and scaling of their difference and the soft
update of a survivor bit. The block report lists in full only the five worst
paths, which all start at ``sample_i``. In the decoder the selection stage, from the weight
registers to the chosen pattern and its error positions, has +1,916 ps with
four patterns.

Not run
-------

- Placement, clock tree, routing and the timing that follows them, so no wire
  delay, clock skew or reset timing is in these numbers.
- Timing at the fast (BC) corner and hold checks.
- The decoder lane with ``TestBits`` = 3. Four patterns already give 42,323
  cells, above the 40,000-cell size for one run.
- The whole equalizer in either build and the whole detector on their own.
- The whole large and small builds (``make synth``, ``make synth-small``).
  The slang frontend gives every instance a module of its own (ten detector
  blocks, 160 detector stages, 5,120 constant multipliers), and a first run
  of the large build that mapped them all was stopped by the machine's
  memory limit at 17.9 GB in the technology mapping. ``syn/dedup_rtlil.py``
  now merges modules whose bodies are equal before synthesis, which leaves
  475 of 6,116 modules. With it the large build passed the coarse and fine
  passes in about 40 minutes and was still in ABC mapping, one module after
  the other, when this release was made, over two hours after its start
  on a machine shared with simulation builds. So there is no cell count,
  area or slack for either whole build yet.
- The detector block with resource sharing. It was stopped after 12 minutes
  flat and after 30 minutes with the pair and stage modules kept, both times
  still in the sharing pass.
