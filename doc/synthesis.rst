Synthesis and layout
====================

The lane is synthesized on ASAP7 at one clock of 3,012 ps (332.03 MHz) in
three ways. The equalizer, the sequence detector and the decoder hold the
longest paths, so each is synthesized on its own at a reduced size that keeps
the logic depth of the full unit, and the control units (clock recovery,
adaptation, monitor, sequencer, timing correction and register block) are
synthesized whole. Both builds are also synthesized whole with the hierarchy
kept and timed unit by unit (``make synth``, ``make synth-small``). The small
build is laid out unit by unit (``make pnr``), each unit whole or, past 40,000
cells, at a reduced size set by its own parameters. The files are in
``syn/``: one flow configuration selected by ``UNIT``, one constraint file,
the timing scripts, the harness modules of the reduced sizes and the scripts
that read the reports.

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
   * - Clock reference of the port delays
     - clock pin of the unit's first flop (``-reference_pin``)
   * - Reset ports (``*rst_n*``)
     - timed as data inputs, cut in the pre-placement timing scripts only

Every unit input in the lane, the resets included, is driven by a flop of the
unit before it, and the 602 ps (a fifth of the period) covers that flop, the
wire and any logic ahead of the port. The flops on both sides of a unit port
sit on the same clock tree as the unit's own flops, so the port delays are
taken from the clock at the clock pin of one of the unit's flops and not from
the ideal clock at the port. Before clock tree synthesis that pin sees the
ideal clock and nothing changes. Once the clock is propagated, the port delays
follow the tree's insertion delay at each corner, which in the routed units is
about twice as long at WC as at BC. Taken from the ideal clock, the minimum
input delay would make hold repair delay every short input path by the tree's
insertion delay. A virtual clock with a source latency is not used, because
that latency is one figure for both corners and would be optimistic at one of
them. The reference is a single leaf of the tree, and the leaf of the driving
flop in the lane is not known, so the skew between leaves (up to 60 ps at WC
and 27 ps at BC in the routed units) is not covered. The same file constrains
synthesis and layout. The resets have no buffer tree before placement, so the
set-up that ``syn/pre_place_sta.tcl``, ``syn/unit_sta.tcl`` and
``syn/path_depth.tcl`` share (``syn/sta_setup.tcl``) adds a false path from
every ``*rst_n*`` port before they report, and the layout run times recovery
and removal on the buffered reset nets.

Running it
----------

``FLOW_HOME`` must point at the flow scripts. ``make -f syn/Makefile
synth-units`` runs the twelve units one after another and prints one line per
unit. Each unit also has its own target (``synth-ffe_slice``,
``synth-mlsd_stage``, ``synth-mlsd_pair``, ``synth-mlsd_block``,
``synth-chase``, ``synth-cdr``, ``synth-adapt``, ``synth-mon``, ``synth-seq``,
``synth-timing_corr``, ``synth-tc_slice``, ``synth-regs``), and ``synth-window`` sums the
register window of the adaptation unit across the register block (Control
units). ``synth-adc_cap`` synthesizes the sample capture whole, and
``synth-cdr_slice``, ``synth-adc_cap_slice`` and ``synth-adapt_slice`` the
reduced sizes that ``make pnr`` lays out. These four are not part of
``synth-units``.
``synth-timing_corr_parts`` synthesizes the timing correction with every
module kept and gives the cells of each part. ``make -f syn/Makefile synth`` synthesizes the whole large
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
   * - ``BUILD``
     - ``large``
     - Build of the units that take ``BUILD`` (``small`` for the small
       build)
   * - ``TC_SLICE_BLOCKS``
     - 1
     - ``Blocks`` of the timing correction slice (small build)
   * - ``CDR_SLICE_KEPT``
     - 20
     - Kept symbols of ``cdr_slice``, not a power of two
   * - ``ADC_CAP_SLICE_SUB_ADCS``, ``ADC_CAP_SLICE_SYMS``
     - 16, 16
     - ``SubAdcs`` and ``Syms`` of ``adc_cap_slice``
   * - ``ADAPT_SLICE_TAPS``
     - 5
     - Taps whose bank write ``adapt_slice`` passes on
   * - ``PATH_ENDS``
     - empty
     - End point patterns of ``synth-paths-<unit>``
   * - ``SYN_TMP``
     - ``build/syn/tmp``
     - ``TMPDIR`` given to Yosys and ABC

Per unit, the flow leaves ``synth_stat.txt`` (cells and area),
``pre_place_timing.rpt`` (the five worst endpoints in full, TNS and WNS),
``pre_place_groups.txt`` (worst slack into each register group) and
``pre_place_summary.txt`` in ``reports/asap7/<unit>/base``.

Units and sizes
---------------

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
       eight-level prefix path with its carry resolution remains. The
       harness takes ``BUILD`` (large by default) and passes the
       adaptation write port through. Its row under Synthesis results was synthesized
       before that port was connected, when the banks took only register
       writes.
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
   * - ``cdr``
     - ``avr_cdr``
     - The clock recovery: phase detector, error sums, loop filter, frequency
       detector, lock detector with both rotation monitors, and its registers.
   * - ``adapt``
     - ``avr_adapt``
     - The adaptation unit with its vote, update and register modules.
   * - ``mon``
     - ``avr_mon``
     - The monitor: disagreement and FEC counters, PRBS checker, histogram
       and registers. ``avr_delay_line`` is read with it.
   * - ``seq``
     - ``avr_seq``
     - The sequencer and its registers.
   * - ``timing_corr``
     - ``avr_timing_corr``
     - The timing correction with its estimates, correction and registers,
       flattened (``avr_slice_error`` is not part of it). ``BUILD``
       selects the build.
   * - ``timing_corr_parts``
     - ``avr_timing_corr``
     - The same with every module kept. ``syn/whole_report.py`` gives the
       cells and slack of each top-level instance, one estimate per block
       and the correction of the word.
   * - ``tc_slice``
     - ``avr_tc_slice``
     - The timing correction at its reduced size for layout, small build,
       ``Blocks`` = ``TC_SLICE_BLOCKS`` ending with the last block of the
       word.
   * - ``regs``
     - ``avr_regs``
     - The APB slave and the block's own registers.
   * - ``adc_cap``
     - ``avr_adc_cap``
     - The sample capture: trims, statistics and loss-of-signal sum.
   * - ``cdr_slice``, ``adc_cap_slice``, ``adapt_slice``
     - ``avr_syn_cdr_slice``, ``avr_adc_cap``, ``avr_syn_adapt_slice``
     - The reduced sizes of the layout (below).
   * - ``rxdsp``
     - ``avr_rxdsp``
     - The whole lane in the large build. ``SYNTH_HIERARCHICAL`` keeps every
       module, and ``syn/dedup_rtlil.py`` merges the identical modules that
       the frontend makes per instance, so each unique module is synthesized
       and mapped once. Resource sharing is skipped as for the block.
   * - ``rxdsp_small``
     - ``avr_rxdsp``
     - The same for the small build (``BUILD`` = ``BUILD_SMALL``).

For ``rxdsp`` and ``rxdsp_small``, ``syn/whole_report.py`` sums the cells
and area of every top-level instance over its submodules from the Yosys
statistics, and times each instance on its own with OpenSTA
(``syn/unit_sta.tcl``): the instance's module is linked as the top and its
ports take the unit constraints above, as in the unit runs. An instance of
more than 550,000 cells (the equalizer and the detector) is timed by the
instances inside it instead, and a module shared by several instances is
timed once. A timing run over a whole build needs more than 9 GB of memory,
so the lane is timed by unit. Paths between units are covered by the 602 ps that
the constraints leave at each port. The logic of a split unit outside its
instances and the top level's own cells are counted but not timed, and the
table says how many cells that is. The script writes one line per unit, the
total and the file with the worst path (``whole_summary.txt``).

The slicer share of ``ffe_slice`` has the logic depth of the real slicer but
not its area, because the 160 copies of the per-symbol comparators are merged
into one.

The layout takes the units below. A unit of at most 40,000 cells is laid out
whole, and a larger one at a reduced size that keeps the logic depth of its
longest path.

.. list-table:: Units and sizes laid out
   :header-rows: 1

   * - Unit
     - Top and parameters
     - Size
   * - ``seq``
     - ``avr_seq``
     - whole
   * - ``ffe_slice``
     - ``avr_syn_ffe_slice``, ``BUILD`` = ``BUILD_SMALL``
     - Equalizer group and slicer at reduced size. One output symbol of the
       12-tap equalizer with both coefficient banks, its 12 products, sum,
       round and saturation, and the 80-symbol slicer whose per-symbol
       comparators merge into one full-depth prefix path.
   * - ``mlsd_stage``
     - ``avr_syn_mlsd_stage``, ``Pair`` = 11
     - Detector block at reduced size, one stage behind launch flops
   * - ``mlsd_pair``
     - ``avr_mlsd_pair``
     - Detector block at reduced size, one pair unit
   * - ``chase``
     - ``avr_chase``, ``TestBits`` = 1
     - Decoder lane with two test patterns instead of eight
   * - ``regs``, ``demap``, ``skew`` (``avr_mlsd_skew``), ``target``,
       ``mon``, ``cwlock``
     - the unit's own top, ``BUILD`` = ``BUILD_SMALL`` where it has one
     - whole
   * - ``tc_slice``
     - ``avr_tc_slice``, ``Blocks`` = 1
     - Timing correction at reduced size, one block
   * - ``slice_error``
     - ``avr_slice_error``, ``BUILD`` = ``BUILD_SMALL``, ``Syms`` = 40
     - Slicer error at half a word. Every symbol has the same depth, a
       subtraction and a clamp.
   * - ``cdr_slice``
     - ``avr_syn_cdr_slice``, ``BUILD`` = ``BUILD_SMALL``, ``Kept`` = 20
     - Clock recovery of the small build with 20 distinct symbols repeated
       over the 80-symbol word
   * - ``adc_cap_slice``
     - ``avr_adc_cap``, ``BUILD`` = ``BUILD_SMALL``, ``SubAdcs`` = 16,
       ``Syms`` = 16
     - Sample capture with every sub-ADC and one symbol each
   * - ``adapt_slice``
     - ``avr_syn_adapt_slice``, ``BUILD`` = ``BUILD_SMALL``, ``KeptTaps`` = 5
     - Adaptation unit with the bank write of the first five taps only

The codeword lock held 42,244 cells in the whole small build with the area
script. Its three parts mapped with the speed script
(``UNIT`` = ``cwlock_fsm``, ``cwlock_hunt`` and ``cwlock_align``) hold 613,
8,475 and 27,039 cells, 36,127 together, so it is laid out whole.

The units of the small build over 40,000 cells, with the cells of the whole
small build (``make synth-small``, ABC area script), are reduced as follows.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells, small build
     - Parameter that reduces it, or would be needed
   * - ``avr_adc_cap``
     - 81,912
     - ``SubAdcs`` and ``Syms``, which default to ``sub_adc_count(BUILD)``
       and ``syms_per_word(BUILD)``. ``make pnr`` uses 16 and 16.
   * - ``avr_cdr``
     - 51,295
     - Only ``BUILD``. ``avr_syn_cdr_slice`` repeats 20 kept symbols over
       the word (``cdr_slice`` in ``make pnr``).
   * - ``avr_mlsd_block``
     - 298,775
     - The window comes from ``Pairs`` in ``avr_mlsd_pkg``. A ``Pairs``
       parameter on the block would allow a whole block with a short window.
       Until then the pair unit and one stage are laid out.
   * - ``avr_timing_corr``
     - 188,600 (``synth-timing_corr BUILD=small``)
     - ``avr_tc_slice`` takes ``Blocks``, the neighbouring block sums and
       decisions and the gain-tap products as ports (``tc_slice`` in
       ``make pnr``). With ``Blocks`` = 1 it holds 37,879 cells
       (``synth-tc_slice``, speed script).
   * - ``avr_slice_error``
     - 29,614
     - ``Syms``, 80 by default in the small build and 40 in ``make pnr``.
       Under 40,000 cells in this release
   * - ``avr_adapt``
     - 52,805
     - Only ``BUILD``. ``avr_syn_adapt_slice`` passes on the bank write of
       the first five taps only (``adapt_slice`` in ``make pnr``).

The reduced sizes of the clock recovery, the sample capture and the
adaptation unit keep the paths with the least slack at their full depth. The
table below compares those paths before placement in the unit synthesized
whole and at the reduced size, both in the small build with the speed script.
Cells on path counts the mapped cells from the start point to the end point,
as ``make -f syn/Makefile synth-paths-<unit> BUILD=small`` prints them for
the end points given in ``PATH_ENDS`` (for example ``PATH_ENDS="u_pd.sum_o*/D"``).

``cdr_slice`` (``syn/avr_syn_cdr_slice.sv``) gives symbol k of the 80-symbol
word the inputs of kept symbol k mod 20 (``CDR_SLICE_KEPT``). The clock
recovery inside is the small build's own, so the phase detector sum and both
error sums keep their 80 leaves and seven adder levels, while synthesis merges
the repeated votes, magnitudes and eye compares and the repeated subtrees. A
kept count that is a power of two would make the two halves of some tree node
the same signal, so that the adder folds, and the harness refuses one. The
worst path, from ``restart_i`` and ``enable_i`` through the loop filter into
the integrator, does not depend on the symbol count. The trees map to two or
three cells fewer than in the whole unit and gain 111 ps and 230 ps, which is
taken as a difference in mapping, since ABC maps to the clock period and
stops once it is met (with 40 kept symbols the same two paths had +926 ps and
+1,038 ps).

``adc_cap_slice`` is ``avr_adc_cap`` with the small build's 16 sub-ADCs and
one symbol each (``SubAdcs`` = 16, ``Syms`` = 16). Its two worst paths keep
their depth: the trim of a symbol (offset, gain product, rounding and
saturation) from the trim settings, and the 16-way statistics select from
``stat_select`` to ``status_o``. Each trim setting drives one symbol instead
of five, and the trim path is 112 ps faster for it. The sum of each
sub-ADC's samples in a word shrinks to one sample, and the group sums become
3 bits narrower. Both had more than 1,800 ps of slack in the whole unit.
Fewer sub-ADCs would cut the statistics select instead.

``adapt_slice`` (``syn/avr_syn_adapt_slice.sv``) passes on every output of
``avr_adapt`` except the bank write of the taps past the first five
(``ADAPT_SLICE_TAPS``), the four pre-cursor taps and the main tap. Synthesis
drops the votes, totals, update arithmetic and write registers of the other
seven taps. Every sub-ADC, level and estimate and the whole register window
stay, so the worst path, from the vote totals through the sum of every
sub-ADC's trim vote, the shift and the add into the registered trim sums, is
the same. The update of a tap has the same depth for every tap. Since the
vote totals of the absent taps and sub-ADCs are held at zero, the ABC speed
script maps the unit. Whole it then holds 39,489 cells, just under the 40,000
of one layout run, and the reduced size was kept to shorten the layout. These
figures are from the RTL whose trim range checks read the registered sums.

.. list-table:: Worst paths before placement, whole and reduced, small build
   :header-rows: 1

   * - Unit
     - Path
     - Whole (ps, cells on path)
     - Reduced (ps, cells on path)
   * - ``cdr``
     - ``restart_i`` or ``enable_i`` to the loop integrator
     - +788, 31
     - +767, 32
   * - ``cdr``
     - ``error_i`` to the error magnitude sum
     - +842, 31
     - +953, 29
   * - ``cdr``
     - ``slice_i`` to the phase detector sum
     - +963, 30
     - +1,194, 27
   * - ``adc_cap``
     - trim settings to ``sample_o``
     - +1,049, 29
     - +1,160, 25
   * - ``adc_cap``
     - ``stat_select`` to ``status_o``
     - +1,091, 17
     - +1,041, 20
   * - ``adc_cap``
     - samples to the per-word sum of a sub-ADC
     - +2,022, 21
     - +2,836, 3
   * - ``adapt``
     - vote totals to a gain trim sum
     - +875, 45
     - +905, 44
   * - ``adapt``
     - vote totals to an offset trim sum
     - +880, 45
     - +941, 41
   * - ``adapt``
     - step settings to a tap
     - +1,202, 44
     - +1,296, 38

.. table:: Unit synthesis for the reduced sizes, small build

   ==================  ======  ===========  ===================================
   Unit                Cells   Worst slack  Target
   ==================  ======  ===========  ===================================
   ``cdr``, whole      48,434  +788 ps      ``synth-cdr BUILD=small``
   ``cdr_slice``       21,274  +767 ps      ``synth-cdr_slice BUILD=small``
   ``adc_cap``, whole  83,850  +1,049 ps    ``synth-adc_cap BUILD=small``
   ``adc_cap_slice``   25,396  +1,041 ps    ``synth-adc_cap_slice BUILD=small``
   ``adapt``, whole    39,489  +875 ps      ``synth-adapt BUILD=small``
   ``adapt_slice``     34,208  +905 ps      ``synth-adapt_slice BUILD=small``
   ==================  ======  ===========  ===================================

Synthesis results
-----------------

Slack is the worst setup slack at 3,012 ps at the slow corner before
placement. The register-to-register column leaves out paths that start at an
input port. The three detector rows come from the current detector RTL, and the
equalizer and decoder rows from the first build, not repeated since.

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
that a block may take at 3,012 ps, with the arithmetic of ``mlsd.rst``. The
block holds 11,733 flops and 15,285 buffers, and its synthesis takes about 70
minutes. A block is more than five times the 40,000 cells of one layout
run. The worst register-to-register path of the detector ends at a
survivor reliability. Between those registers the stage holds the add, the
pairwise modulo compares, the rank pick, the selection of the winner and its
competitor, the subtraction and scaling of their difference and the soft
update of a survivor bit. The block report lists in full only the five worst
paths, which all start at ``sample_i``. In the decoder the selection stage, from the weight
registers to the chosen pattern and its error positions, has +1,916 ps with
four patterns.

Control units
~~~~~~~~~~~~~

The control units were synthesized whole with the large-build parameters.
The adaptation row is from this release's RTL, with the slope-tap group.
The clock recovery, monitor and sequencer rows come from the RTL before the
clock recovery's window-pair vote became one module (``avr_cdr_vote``),
which kept every register and expression of those units. Only 2,420 of the
clock recovery's cells are flops, and most of the rest is the per-symbol
lookup, difference and compare of the eye count. A path that leaves less
than 300 ps for wires is pipelined, and none does.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um2)
     - Worst slack
     - Worst path
     - Worst register-to-register slack and path
     - Target
   * - ``cdr``
     - 86,305
     - 9,482
     - +642 ps
     - ``error_i`` to the error magnitude sum register (``u_error``)
     - +1,145 ps, magnitude sum register to the frequency step count
     - ``synth-cdr``
   * - ``adapt``
     - 79,450
     - not recorded
     - +647 ps
     - the trim path, as before the slope taps (the slope paths have at
       least +1,583 ps)
     - not recorded
     - ``synth-adapt ABC_AREA=1``
   * - ``mon``
     - 50,168
     - 7,678
     - +1,384 ps
     - ``reg_req_i`` to ``reg_rsp_o`` read data
     - +1,834 ps, carry of a 32-bit FEC counter
     - ``synth-mon``
   * - ``seq``
     - 1,714
     - 249
     - +1,419 ps
     - ``reg_req_i`` to ``reg_rsp_o`` read data
     - +2,221 ps, step timer to a restart counter
     - ``synth-seq``
   * - ``regs``
     - 1,423
     - 146
     - +1,358 ps
     - ``paddr_i`` to ``prdata_o``
     - +2,814 ps
     - ``synth-regs``

The ABC speed script stops with an internal assertion in ABC on the large
build's ``adapt`` (``Gia_ManAppendAnd``), so that row was mapped with the
flow's area script (``ABC_AREA=1``), which gives slower logic than the speed
script.

The histogram clear of the monitor reaches every bin flop, and every path into
a bin flop, the clear included, has at least +1,875 ps with the buffers that
ABC inserts.

Timing correction
~~~~~~~~~~~~~~~~~

Each block's 16 votes are summed once and registered, and every window is
formed from the registered block sums in the next two cycles
(``timing_corr.rst``). The slope is formed from the slicer decisions with
seven slope taps. The gain times each tap is a control register, the window
of each block is multiplied by it in the cycle of the phase, and each symbol
then selects one, three, minus one or minus three times each block product
and adds them. The unit's limits are 400,000 cells in the large build,
flattened, and at least +300 ps of slack in both builds. Both builds were
synthesized flattened from this release's RTL with the ABC speed script,
and both meet the limits.

.. list-table:: Timing correction, flattened
   :header-rows: 1

   * - Build
     - Cells
     - Area (um2)
     - Flops
     - Worst slack and path
     - Target
   * - large
     - 350,779
     - 42,401
     - 15,720
     - +668 ps, block sum register to the phase-tap product register
     - ``synth-timing_corr``
   * - small
     - 188,600
     - 23,169
     - 9,660
     - +626 ps, ``error_i`` to the block sum register (register to
       register +872 ps)
     - ``synth-timing_corr BUILD=small``

The large run took about 27 minutes and the small run about 14, on a
machine shared with other builds. With five slope taps the unit held
263,434 cells (large) and 144,615 (small).

The slice for layout (``avr_tc_slice``, small build, ``Blocks`` = 1, the
last block of the word) takes the neighbouring block sums, the
neighbouring decisions and the gain-tap products as ports, because the unit
forms those products once for all blocks. It holds 37,879 cells (4,685 um2,
2,037 flops), below the 40,000 cells of one layout run
(``make -f syn/Makefile synth-tc_slice``). The worst slack is +536 ps, from
``neighbour_sum_i``, and the worst register-to-register path has +1,039 ps.
With its own gain-tap register the slice held 40,594 cells.
``synth-timing_corr_parts`` was not run on this release.

Register window
~~~~~~~~~~~~~~~

The unit constraints launch every input from a flop with 602 ps to spare,
which does not hold for the register window. ``reg_req`` is the APB input
passed on by ``avr_regs``, and ``reg_rsp`` returns through its response
multiplexer to ``prdata_o`` and ``pslverr_o``. The paths of the window are
therefore summed across the two units by ``make -f syn/Makefile synth-window
ABC_AREA=1`` (``syn/window_sta.tcl``), which times both unit netlists in one
OpenSTA run. A term is the worst path of one unit between the ports
concerned, less the 602 ps input delay at the unit boundary, or from the
clock edge for a path that starts at a flop. The sums add the 602 ps input
and output delays at the APB pins. Because every term is the worst of its
unit, a sum can only overstate a path.

.. list-table:: Register window of ``adapt`` across ``avr_regs``
   :header-rows: 1

   * - Path
     - Sum (ps)
     - Slack
   * - APB data pins (``paddr_i``, ``pwdata_i``, ``pstrb_i``) to the ratio
       check flops
     - 21 in ``avr_regs``, then the unit's own slack of +1,243 ps, which
       includes the input delay and the byte merge and ratio check
     - +1,222 ps
   * - Ratio check flop to ``pslverr_o``
     - 245 + 183 + 602
     - +1,982 ps
   * - APB data pins to ``pslverr_o`` (decode and ownership)
     - 602 + 21 + 417 + 183 + 602
     - +1,186 ps
   * - ``psel_i``, ``penable_i``, ``pwrite_i`` to ``pslverr_o``
     - 602 + 190 + 59 + 183 + 602
     - +1,376 ps
   * - APB data pins to ``prdata_o`` (read multiplexer)
     - 602 + 21 + 604 + 277 + 602
     - +905 ps
   * - ``psel_i``, ``penable_i``, ``pwrite_i`` to ``prdata_o``
     - 602 + 190 + 146 + 277 + 602
     - +1,194 ps

The ratio check takes the address, data and strobes of the cycle before the
access phase, which APB holds, so the transfer keeps zero wait states
(``interface.rst``, APB port).

Whole builds
~~~~~~~~~~~~

The small build was synthesized whole from the previous release's RTL. ABC
mapped it with the flow's area script (``ABC_AREA=1``), and identical
instances are shown once with their count. The run took 39 minutes of wall
time, 2,271 CPU seconds and at most 3.6 GB of memory with ``NUM_CORES`` = 1.

.. table:: Small build, ``make synth-small``

   ==============================================  =========  ==========  ================
   Unit                                            Cells      Area (um2)  Worst slack (ps)
   ==============================================  =========  ==========  ================
   ``u_adc_cap``                                   81,912     9,870       +1,044
   ``u_ffe``, five groups                          464,175    57,776      +1,328
   ``u_ffe.u_slicer``                              103,929    11,276      +615
   ``u_slice_error``                               29,614     3,270       +1,678
   ``u_target``                                    14,481     1,679       +331
   ``u_timing_corr`` (five estimates, correction)  189,737    23,036      +999
   ``u_mlsd``, five blocks                         1,493,875  180,242     +1,377
   ``u_mlsd.u_skew``                               16,001     3,205       +1,786
   ``u_demap``                                     7,876      998         +1,812
   ``u_cwlock`` (align, hunt, state)               37,277     4,911       +1,632
   ``g_lane[0].u_chase``                           119,515    15,766      +706
   ``u_cdr``                                       51,295     5,750       +566
   ``u_adapt``                                     52,805     6,571       +648
   ``u_seq.u_fsm``                                 1,148      161         +1,462
   ``u_mon`` (four parts)                          37,416     5,403       +1,340
   ``u_regs``                                      1,033      111         +1,430
   not timed (top level and glue)                  10,701
   total                                           2,712,790  331,889     +331
   ==============================================  =========  ==========  ================

Every unit leaves at least 300 ps for wires, and the timing correction
meets its limit (+999 ps at 189,737 cells). ``u_target`` keeps +331 ps, the
least of any unit.

The large build was synthesized whole from the same RTL, in 71 minutes of
wall time, 4,219 CPU seconds and at most 5.4 GB of memory with
``NUM_CORES`` = 1. Every unit leaves at least 300 ps for wires. The least
is ``u_adapt`` with +305 ps, on the path from a trim vote total to a trim
sum register, then ``u_target`` with +331 ps. ``make synth`` stops at the
netlist, because the flow's database step after it passes 16 GB of memory
on the large build.

.. table:: Large build, ``make synth``

   =============================================  =========  ==========  ================
   Unit                                           Cells      Area (um2)  Worst slack (ps)
   =============================================  =========  ==========  ================
   ``u_adc_cap``                                  160,099    19,436      +768
   ``u_ffe``, ten groups                          1,865,010  232,300     +1,274
   ``u_ffe.u_slicer``                             218,110    23,767      +465
   ``u_slice_error``                              59,948     6,593       +1,690
   ``u_target``                                   14,481     1,679       +331
   ``u_timing_corr`` (ten estimates, correction)  368,274    44,180      +897
   ``u_mlsd``, ten blocks                         3,018,400  361,699     +1,379
   ``u_mlsd.u_skew``                              32,001     6,410       +1,786
   ``u_demap``                                    14,642     1,850       +1,824
   ``u_cwlock`` (align, hunt, state)              62,656     7,768       +1,626
   ``g_lane[0..1].u_chase``, two lanes            240,012    31,628      +706
   ``u_cdr``                                      90,395     9,934       +621
   ``u_adapt``                                    80,757     10,146      +305
   ``u_seq.u_fsm``                                1,148      161         +1,462
   ``u_mon`` (five parts)                         50,379     7,742       +1,226
   ``u_out_delay``                                3,367      669         +2,292
   ``u_regs``                                     1,421      146         +1,370
   not timed (top level and glue)                 12,570
   total                                          6,293,670  768,182     +305
   =============================================  =========  ==========  ================

A detector block holds 298,775 cells in this release's small build and
301,840 in its large build, against 221,660 in the ``mlsd_block`` run. That
run flattens the block, so synthesis removes the survivor and reliability
bits that no later stage reads. With the hierarchy kept, every stage module
keeps all its outputs. The figure against the 250,000-cell limit of a block
is the flattened one, and the kept hierarchy is what a layout of the whole
lane would start from.

Layout of the small build
-------------------------

``make pnr`` takes the small build (``BUILD`` = ``small``, which sets
``avr_pkg::BUILD_SMALL``) through the stock flow unit by unit, from synthesis
to the routed and extracted block. It uses the same ``syn/config.mk`` and
``syn/avr_units.sdc`` as unit synthesis, so the clock, the port delays and
the resets are those of the constraints table above. A unit of at most
40,000 cells is laid out whole. A larger unit is laid out at a reduced size
set by its own parameters, which keeps the logic depth of its longest path.
A run passes when every net is routed, the detailed router leaves no
violation, and neither setup nor hold slack is negative at the slow (WC) or
the fast (BC) corner, timed with the parasitics extracted from the routed
block.

Yosys skips its own generic ABC pass (``-noabc``), but the flow's ABC speed
script still maps the netlist to the WC cells with the clock period as its
delay target, so placement starts from a timing-driven netlist. The flow's
repair steps after placement, clock tree synthesis and global routing then
size and buffer against both corners.

.. list-table:: Layout settings (``syn/config.mk``)
   :header-rows: 1

   * - Variable
     - Value
     - Reason
   * - ``CORE_UTILIZATION``
     - 40, and 25 for ``regs`` and ``cwlock``
     - Room for the hold buffers and for the pins of the wide unit ports.
       At 40 the register block's die edge holds 708 pin positions for its
       889 pins, and the codeword lock's first detailed routing pass left
       12,102 violations although global routing had no overflow.
   * - ``PLACE_DENSITY_LB_ADDON``
     - 0.20
     - Spreads the cells above the placer's lowest density for routing
   * - ``HOLD_SLACK_MARGIN``
     - 20 ps
     - Hold repair works to +20 ps on estimated parasitics, so that the
       extracted slack after routing stays positive
   * - ``CORNERS``
     - WC BC
     - Slow corner for setup, fast corner for hold, both checked for both

``make pnr`` runs the units one after another and prints one table,
``make -f syn/Makefile pnr-<unit>`` runs one unit and prints its row, and
``pnr-report`` prints the table of the runs that exist. Results go to
``build/pnr`` unless ``PNR_BUILD`` names another folder. A unit that stops
in the flow does not stop the next one. The table shows it as stopped, and
the target fails, as it does when any unit misses. The table comes from
``syn/pnr_report.py``. It reads the synthesis statistics, the detailed
router's violation count and the final cell count and area of each unit,
then loads the final database with its extracted parasitics in OpenROAD and
times it at each corner, because the flow's own metrics hold only the worse
of the two. A signal net of two or more pins that has no wire counts as not
routed. To run a unit again after an RTL change, its folders under
``build/pnr`` are removed first.

The results below are those of this release's small build. Cells after
layout include the clock tree, the hold and repair buffers and the tap
cells. Run times are the sum of the flow steps, at two threads
(``NUM_CORES=2``) for ``seq``, ``regs``, ``ffe_slice``, ``mlsd_pair``,
``skew``, ``slice_error``, ``chase`` and ``cdr_slice``, at four for
``adapt_slice``, ``mon`` and ``adc_cap_slice`` and at three for the other
rows. ``cwlock`` was laid out alone on the machine at three threads, with a
peak router memory of 16.7 GB. It ran from the RTL in which the aligner's
window was still written out in the aligner and the hunt; the package
function that now serves both gives the same window and cycle count in both
builds, so the logic is the same. ``mon`` and ``adc_cap_slice`` were laid out alone on the machine, with
a peak router memory of 12.9 GB and 8.6 GB. The ``adapt_slice`` row
stands on the previous release's RTL, because this release added the
slope-tap group to the unit, and it has not been laid out again. DRC is the detailed router's
violation count, Min the run time in minutes, and the total negative slack
is 0 at both corners in every row.

.. table:: Results, ``make pnr``, worst slack in ps at each corner

   =================  ===========  ============  ==========  ================  ===  ========  =======  ========  =======  ===
   Unit               Synth cells  Layout cells  Area (um2)  Routed nets       DRC  WC setup  WC hold  BC setup  BC hold  Min
   =================  ===========  ============  ==========  ================  ===  ========  =======  ========  =======  ===
   ``seq``            1,714        2,264         278         2,142 of 2,142    0    +1,222    +25      +1,549    +24      9
   ``ffe_slice``      10,536       12,202        1,389       12,129 of 12,129  0    +741      +28      +1,650    +23      32
   ``mlsd_pair``      11,383       12,436        1,445       11,923 of 11,923  0    +1,258    +17      +1,884    +23      36
   ``mlsd_stage``     11,483       15,220        1,797       15,295 of 15,295  0    +887      +16      +2,036    +19      67
   ``regs``           1,038        1,759         154         2,167 of 2,167    0    +1,185    +30      +1,519    +30      7
   ``demap``          7,353        10,076        1,110       10,396 of 10,396  0    +1,502    +27      +1,994    +26      34
   ``target``         13,694       15,385        1,690       14,708 of 14,708  0    +75       +25      +1,332    +26      59
   ``skew``           16,001       27,797        3,964       26,962 of 26,962  0    +1,603    +18      +1,746    +19      65
   ``slice_error``    15,198       16,772        1,794       16,563 of 16,563  0    +1,405    +14      +1,937    +16      57
   ``chase``          18,019       19,859        2,778       19,513 of 19,513  0    +1,518    +23      +1,998    +22      45
   ``cdr_slice``      21,274       22,701        2,524       22,273 of 22,273  0    +312      +22      +1,439    +23      64
   ``adapt_slice``    34,208       38,799        4,701       37,452 of 37,452  0    +383      +24      +1,321    +24      43
   ``mon``            34,607       44,851        5,758       43,976 of 43,976  0    +1,111    +19      +1,549    +15      111
   ``adc_cap_slice``  25,396       28,433        3,432       27,564 of 27,564  0    +770      +26      +1,327    +23      56
   ``cwlock``         37,977       46,442        5,653       44,576 of 44,576  0    +1,334    +23      +1,888    +21      68
   =================  ===========  ============  ==========  ================  ===  ========  =======  ========  =======  ===

``tc_slice`` has no passing run of this release's RTL. It holds 37,879
cells after synthesis (``synth-tc_slice``) and had not been laid out when
these results were taken.

On the codeword lock the detailed router started from 11,086 violations
after its first pass and cleared them in later passes. The run before the
two-step aligner (36,776 / 44,134 cells) left 10,977 after its first pass,
8,015 of them on M2, and was stopped for lack of memory.

At 25 % utilization the placer works at a density of 0.45 on the codeword
lock (0.59 at 40 %), and 27 % of the M2 and M3 tracks are in use after
global routing.

In ``ffe_slice`` the worst setup path at WC runs from an input port to a
slicer output register (+741 ps), and the worst register-to-register path
ends at the same registers (+1,004 ps). In ``mlsd_pair`` the worst setup
path at WC ends at a branch metric register (+1,258 ps), and the worst
register-to-register path at the two-step merge register (+1,564 ps). In
``target`` the worst setup path at WC ends at a ``target_o`` register
(+75 ps), against +634 ps before placement in the whole small build (area
script). In ``slice_error`` it runs from ``slice_i`` to an ``error_o``
register (+1,405 ps), and in ``chase`` (``TestBits`` = 1) from ``cw_i`` to
the group index register (+1,518 ps, against +1,499 ps before placement).

``skew`` is a delay line of 7,360 flops with no logic between them. Its worst
setup check at WC is the recovery of a flop from ``rst_ni`` (+1,603 ps), and
the worst data path runs from ``eq_i`` to ``sample_o`` (+1,671 ps). Hold
repair added 1,764 buffers for 883 endpoints under the 20 ps margin, and the
detailed router cleared its 5,523 starting violations in its fifth iteration.

In ``cdr_slice`` the worst setup path at WC runs from ``dp_rst_ni`` through
the loop filter into the integrator (+312 ps). The pre-placement figure of
+767 ps leaves the reset ports out, and ``dp_rst_ni`` also enters the loop
as data, in its run enable.

.. table:: Clock insertion delay of the routed trees

   =================  ==========  ==========
   Unit               WC (ps)     BC (ps)
   =================  ==========  ==========
   ``demap``          117 to 138  64 to 80
   ``mlsd_stage``     150 to 182  84 to 104
   ``target``         117 to 143  65 to 85
   ``skew``           179 to 220  105 to 132
   ``slice_error``    132 to 155  76 to 94
   ``chase``          149 to 209  84 to 109
   ``cdr_slice``      148 to 169  84 to 99
   ``ffe_slice``      117 to 136  67 to 80
   ``seq``            112 to 127  57 to 66
   ``regs``           75 to 84    38 to 43
   ``mlsd_pair``      118 to 136  66 to 78
   =================  ==========  ==========

The clock insertion delays of ``adapt_slice`` were not read.

``make -f syn/Makefile pnr-netlist-<unit>`` runs the routed netlist
(``6_final.v``) in Icarus Verilog with the platform's RVT cell models
(``syn/netlist_check.py``). Every flop starts unknown, the resets are held low
for 4 cycles and released, and every other input takes a random value in each
of 204 cycles. The check fails when an output still has an unknown bit in the
second half of the 200 cycles after the release. It ignores cell delays and
checks no output value. The routed netlists of all fifteen passing units
(``demap``, ``mlsd_stage``, ``target``, ``seq``, ``regs``, ``ffe_slice``,
``mlsd_pair``, ``skew``, ``slice_error``, ``chase``, ``cdr_slice``,
``adapt_slice``, ``mon``, ``adc_cap_slice`` and ``cwlock``) pass, each in under 40 s and
0.6 GB. Every output of every unit but ``adapt_slice`` is known already when
the reset is released.

The wall time and peak memory below are those of the whole ``pnr-<unit>``
target under ``/usr/bin/time``, and they set how many layouts can share the
machine.

.. table:: Wall time and peak memory of ``make pnr``

   ==============================================================  ===============  =========================
   Target                                                          Wall time (min)  Peak resident memory (GB)
   ==============================================================  ===============  =========================
   ``pnr-seq``                                                     9.7              1.7
   ``pnr-regs``                                                    7.8              1.4
   ``pnr-ffe_slice``                                               32.8             3.9
   ``pnr-mlsd_pair``                                               37.3             4.0
   ``pnr-skew``                                                    65.6             7.6
   ``pnr-slice_error``                                             58.4             4.9
   ``pnr-chase``                                                   45.8             6.3
   ``pnr-cdr_slice``                                               65.0             6.5
   ``pnr-adc_cap_slice``, four threads                             57.0             8.6
   ``pnr-adapt_slice``, four threads                               43.3             11.5
   ``pnr-cwlock``, three threads                                   68.8             16.7
   ``pnr-mon``, four threads                                       111.3            12.9
   ==============================================================  ===============  =========================

Threads are two unless the row says otherwise. The ``cwlock`` run was held
after global routing until the machine had memory for the router, and its
wall time leaves out that wait.

Not run
-------

- Layout of ``tc_slice``, of ``cwlock`` past the first pass of detailed
  routing, and of ``adapt_slice`` on this release's RTL, with their
  routed-netlist checks.
- ``make synth`` and ``make synth-small`` on this release's RTL. The
  whole-build figures above are those of the previous release's RTL, before
  the decision-directed slope, the slope taps and the two-step aligner.
- The flow's database step after ``make synth`` on the large build, and a
  timing run over either whole build (above).
- The large build's adaptation unit with the ABC speed script, which stops
  in ABC. The small build's unit maps with it (39,489 cells, +875 ps,
  ``synth-adapt BUILD=small``).
- The clock recovery on its own since its window-pair vote became one module
  (``avr_cdr_vote``). The change keeps every register and every expression of
  the detector and of both monitors. It is timed inside both whole builds.
- The monitor and sequencer on their own since the same change, and the
  large build's adaptation unit on its own since its last change.
- The decoder lane with ``TestBits`` = 3 on its own, the whole equalizer and
  the whole detector on their own. They are timed inside the whole builds.
- The equalizer slice with the adaptation write port connected, and the
  decoder lane, on the current RTL. Their unit rows are from the first build.
- The detector block with resource sharing. Both runs, flat and with the pair
  and stage modules kept, were stopped in the sharing pass.
