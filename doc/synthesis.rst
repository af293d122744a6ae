Synthesis and layout
====================

The lane is synthesized on ASAP7 at one clock of 3,012 ps (332.03 MHz). The
equalizer, the sequence detector and the decoder hold the longest paths, so
each is synthesized on its own at a reduced size that keeps the logic depth
of the full unit. The control units (clock recovery, adaptation, monitor,
sequencer, timing correction and register block) are synthesized whole. Both
builds are also synthesized whole with the hierarchy kept and timed unit by
unit (``make synth``, ``make synth-small``). The small build is laid out unit
by unit (``make pnr``), each unit whole or, past 40,000 cells, at a reduced
size set by its own parameters. ``syn/`` holds one flow configuration
selected by ``UNIT``, one constraint file, the timing scripts, the harness
modules of the reduced sizes and the scripts that read the reports.

Flow
----

Synthesis is the stock OpenROAD flow for the ASAP7 platform, called with
``syn/config.mk``. The slang frontend reads the package, the unit's file list
(``-F``) and the harness with ``SYNTHESIS`` defined, so the assertion macros
expand to nothing. Yosys runs its coarse passes without its own ABC call, and
the flow's ABC speed script maps the design to the RVT cells of the slow (WC)
libraries with the clock period as its delay target. The platform's adder map
is left empty. ``CORNERS`` names WC and BC for the layout steps.

Before placement the netlist is timed by OpenSTA with the WC libraries only,
an ideal clock and no wire load, so wire delay in the placed block will take
from the slack given for synthesis.

.. table:: Constraints (``syn/avr_units.sdc``)

   ==============================================  ==================================================
   Item                                            Value
   ==============================================  ==================================================
   Clock ``clk_i``                                 3,012 ps (332.03 MHz)
   Input delay on data ports, maximum and minimum  602 ps and 30 ps
   Output delay, maximum and minimum               602 ps and 0 ps
   Clock reference of the port delays              clock pin of the unit's first flop
                                                   (``-reference_pin``)
   Reset ports (``*rst_n*``)                       timed as data inputs, cut in the pre-placement
                                                   timing scripts only
   ==============================================  ==================================================

Every unit input in the lane, the resets included, is driven by a flop of the
unit before it, and the 602 ps (a fifth of the period) covers that flop, the
wire and any logic ahead of the port. The port delays are referred to the
clock pin of one of the unit's own flops, because the flops on both sides of
a unit port sit on the same clock tree. Once the clock is propagated they
follow the tree's insertion delay at each corner, and hold repair does not
have to delay every short input path by it. A virtual clock with a source
latency is not used, because one latency for both corners would be
optimistic at one of them. The skew between leaves (up to 60 ps at WC and
27 ps at BC in the routed units) is not covered. The resets have no buffer
tree before placement, so ``syn/sta_setup.tcl``, which
``syn/pre_place_sta.tcl``, ``syn/unit_sta.tcl`` and ``syn/path_depth.tcl``
share, adds a false path from every ``*rst_n*`` port, and the layout run
times recovery and removal on the buffered reset nets.

Running it
----------

``FLOW_HOME`` must point at the flow scripts. Results go to ``build/syn``
unless ``SYN_BUILD`` names another folder, and ``RTL_DIR`` selects another
RTL tree. Every target below is run as ``make -f syn/Makefile <target>``.

.. list-table::
   :header-rows: 1

   * - Target
     - What it synthesizes
   * - ``synth-units``
     - The twelve units of the next item one after another, one line per
       unit
   * - ``synth-ffe_slice``, ``synth-mlsd_stage``, ``synth-mlsd_pair``,
       ``synth-mlsd_block``, ``synth-chase``, ``synth-cdr``,
       ``synth-adapt``, ``synth-mon``, ``synth-seq``,
       ``synth-timing_corr``, ``synth-tc_slice``, ``synth-regs``
     - One unit each
   * - ``synth-adc_cap``, ``synth-cdr_slice``, ``synth-adc_cap_slice``,
       ``synth-adapt_slice``
     - The sample capture whole, and the reduced sizes that ``make pnr``
       lays out (not in ``synth-units``)
   * - ``synth-timing_corr_parts``
     - The timing correction with every module kept, with the cells of each
       part
   * - ``synth-window``
     - The register window of the adaptation unit across the register
       block (Register window)
   * - ``synth-paths-<unit>``
     - The paths to the end points of ``PATH_ENDS``, with the cells on each
   * - ``synth``, ``synth-small``
     - The whole large build (``UNIT`` = ``rxdsp``) and the whole small
       build (``rxdsp_small``)

.. table:: Make variables

   ============================  ====================  ========================================================
   Variable                      Default               Meaning
   ============================  ====================  ========================================================
   ``NUM_CORES``                 ``nproc``, at most 3  Threads given to the flow
   ``MLSD_PAIR``                 11                    ``Pair`` parameter of the detector stage
   ``CHASE_TEST_BITS``           3                     ``TestBits`` of the decoder lane
   ``CHASE_SOLVED_PATTERNS``     empty                 ``SolvedPatterns`` of the decoder lane, every pattern
                                                       when empty
   ``BUILD``                     ``large``             Build of the units that take ``BUILD`` (``small`` for
                                                       the small build)
   ``TC_SLICE_BLOCKS``           1                     ``Blocks`` of the timing correction slice (small build)
   ``CDR_SLICE_KEPT``            20                    Kept symbols of ``cdr_slice``, not a power of two
   ``ADC_CAP_SLICE_SUB_ADCS``    16                    ``SubAdcs`` of ``adc_cap_slice``
   ``ADC_CAP_SLICE_SYMS``        16                    ``Syms`` of ``adc_cap_slice``
   ``ADAPT_SLICE_TAPS``          5                     Taps whose bank write ``adapt_slice`` passes on
   ``PATH_ENDS``                 empty                 End point patterns of ``synth-paths-<unit>``
   ``SYN_TMP``                   ``build/syn/tmp``     ``TMPDIR`` given to Yosys and ABC
   ============================  ====================  ========================================================

Per unit, the flow leaves ``synth_stat.txt`` (cells and area),
``pre_place_timing.rpt`` (the five worst endpoints in full, TNS and WNS),
``pre_place_groups.txt`` (worst slack into each register group) and
``pre_place_summary.txt`` in ``reports/asap7/<unit>/base``.

Units and sizes
---------------

.. table::

   =====================  =======================  ==============================================================
   Unit                   Top                      Content
   =====================  =======================  ==============================================================
   ``ffe_slice``          ``avr_syn_ffe_slice``    ``avr_ffe`` of the large build with only output symbol 159
                                                   used, so synthesis keeps both coefficient banks, the 24
                                                   products and the 24-tap sum, round and saturation of that one
                                                   symbol. A second ``avr_ffe_slicer`` with 160 symbols takes
                                                   that symbol on every input. Synthesis merges the identical
                                                   per-symbol comparators, and one full eight-level prefix path
                                                   with its carry resolution remains. The harness takes ``BUILD``
                                                   (large by default) and passes the adaptation write port
                                                   through.
   ``mlsd_stage``         ``avr_syn_mlsd_stage``   One ``avr_mlsd_stage`` with ``Pair`` = 11 (14 earlier slots,
                                                   the middle and the end symbol kept), behind launch flops that
                                                   stand in for the pair unit and the previous stage.
   ``mlsd_pair``          ``avr_mlsd_pair``        One pair unit: branch metrics of two steps and the two-step
                                                   merge over the middle state.
   ``mlsd_block``         ``avr_mlsd_block``       One whole detector block, 16 pair units and 16 stages,
                                                   flattened and synthesized without resource sharing.
   ``chase``              ``avr_chase``            One decoder lane, by default at the product size
                                                   (``TestBits`` = 3, every test pattern solved).
                                                   ``CHASE_SOLVED_PATTERNS=2`` gives the reduced size for layout
                                                   (below).
   ``cdr``                ``avr_cdr``              The clock recovery: phase detector, error sums, loop filter,
                                                   frequency detector, lock detector with both rotation monitors,
                                                   and its registers.
   ``adapt``              ``avr_adapt``            The adaptation unit with its vote, update and register
                                                   modules.
   ``mon``                ``avr_mon``              The monitor: disagreement and FEC counters, PRBS checker,
                                                   histogram and registers. ``avr_delay_line`` is read with it.
   ``seq``                ``avr_seq``              The sequencer and its registers.
   ``timing_corr``        ``avr_timing_corr``      The timing correction with its estimates, correction and
                                                   registers, flattened (``avr_slice_error`` is not part of it).
                                                   ``BUILD`` selects the build.
   ``timing_corr_parts``  ``avr_timing_corr``      The same with every module kept. ``syn/whole_report.py`` gives
                                                   the cells and slack of each top-level instance, one estimate
                                                   per block and the correction of the word.
   ``tc_slice``           ``avr_tc_slice``         The timing correction at its reduced size for layout, small
                                                   build, ``Blocks`` = ``TC_SLICE_BLOCKS`` ending with the last
                                                   block of the word.
   ``regs``               ``avr_regs``             The APB slave and the block's own registers.
   ``adc_cap``            ``avr_adc_cap``          The sample capture: trims, statistics and loss-of-signal sum.
   ``cdr_slice``          ``avr_syn_cdr_slice``    The reduced size of the clock recovery for layout (below).
   ``adc_cap_slice``      ``avr_adc_cap``          The reduced size of the sample capture for layout (below).
   ``adapt_slice``        ``avr_syn_adapt_slice``  The reduced size of the adaptation unit for layout (below).
   ``rxdsp``              ``avr_rxdsp``            The whole lane in the large build. ``SYNTH_HIERARCHICAL``
                                                   keeps every module, and ``syn/dedup_rtlil.py`` merges the
                                                   identical modules that the frontend makes per instance, so
                                                   each unique module is synthesized and mapped once. Resource
                                                   sharing is skipped as for the block.
   ``rxdsp_small``        ``avr_rxdsp``            The same for the small build (``BUILD`` = ``BUILD_SMALL``).
   =====================  =======================  ==============================================================

For ``rxdsp`` and ``rxdsp_small``, ``syn/whole_report.py`` sums the cells
and area of every top-level instance over its submodules from the Yosys
statistics and times each instance on its own with OpenSTA
(``syn/unit_sta.tcl``), its ports under the unit constraints above. An
instance of more than 550,000 cells (the equalizer and the detector) is timed
by the instances inside it, and a module shared by several instances is
timed once. A timing run over a whole build needs more than 9 GB of memory,
so the lane is timed by unit, and paths between units are covered by the
602 ps left at each port. The logic of a split unit outside its instances and
the top level's own cells are counted but not timed. The script writes one
line per unit, the total and the file with the worst path
(``whole_summary.txt``).

The slicer share of ``ffe_slice`` has the logic depth of the real slicer but
not its area, because the 160 copies of the per-symbol comparators merge into
one.

A unit of at most 40,000 cells is laid out whole, and a larger one at a
reduced size that keeps the logic depth of its longest path.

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
     - ``avr_chase``, ``TestBits`` = 3, ``SolvedPatterns`` = 2
     - Decoder lane with the whole least-reliable-bit tree and the eight-way
       selection, and the locator, position match and error search of two of
       the eight test patterns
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

The codeword lock holds 42,244 cells in the whole small build with the area
script, but its three parts mapped with the speed script (``UNIT`` =
``cwlock_fsm``, ``cwlock_hunt`` and ``cwlock_align``) hold 613, 8,475 and
27,039 cells, 36,127 together, so it is laid out whole. The units of the
small build over 40,000 cells, with their cells in the whole small build
(``make synth-small``, ABC area script), are reduced as follows.

.. table::

   ===================  ============================  ==========================================================
   Unit                 Cells, small build            Parameter that reduces it, or would be needed
   ===================  ============================  ==========================================================
   ``avr_adc_cap``      81,912                        ``SubAdcs`` and ``Syms``, which default to
                                                      ``sub_adc_count(BUILD)`` and ``syms_per_word(BUILD)``.
                                                      ``make pnr`` uses 16 and 16.
   ``avr_cdr``          55,246                        Only ``BUILD``. ``avr_syn_cdr_slice`` repeats 20 kept
                                                      symbols over the word (``cdr_slice`` in ``make pnr``).
   ``avr_mlsd_block``   298,775                       The window comes from ``Pairs`` in ``avr_mlsd_pkg``. A
                                                      ``Pairs`` parameter on the block would allow a whole block
                                                      with a short window. Until then the pair unit and one
                                                      stage are laid out.
   ``avr_timing_corr``  188,600 (``synth-timing_corr  ``avr_tc_slice`` takes ``Blocks``, the neighbouring block
                        BUILD=small``)                sums and decisions and the gain-tap products as ports
                                                      (``tc_slice`` in ``make pnr``). With ``Blocks`` = 1 it
                                                      holds 37,879 cells (``synth-tc_slice``, speed script).
   ``avr_slice_error``  29,614                        ``Syms``, 80 by default in the small build and 40 in
                                                      ``make pnr``. Under 40,000 cells in this release
   ``avr_adapt``        52,805                        Only ``BUILD``. ``avr_syn_adapt_slice`` passes on the bank
                                                      write of the first five taps only (``adapt_slice`` in
                                                      ``make pnr``).
   ``avr_chase``        119,515 (74,707 flattened     ``SolvedPatterns``, which defaults to 2^``TestBits``.
                        with the speed script,        ``make pnr`` uses 2 (``chase``).
                        ``synth-chase``)
   ===================  ============================  ==========================================================

The reduced sizes of the clock recovery, the sample capture, the
adaptation unit and the decoder lane keep the paths with the least slack at
their full depth. The table below compares those paths before placement in
the unit synthesized whole and at the reduced size, both with the speed
script and in the small build for the units that take ``BUILD``.
Cells on path counts the mapped cells from start to end point, as
``synth-paths-<unit> BUILD=small`` prints them for the end points in
``PATH_ENDS`` (for example ``PATH_ENDS="u_pd.sum_o*/D"``).

``cdr_slice`` (``syn/avr_syn_cdr_slice.sv``) gives symbol k of the
80-symbol word the inputs of kept symbol k mod 20 (``CDR_SLICE_KEPT``). The
phase detector sum and both error sums keep their 80 leaves and seven adder
levels, while synthesis merges the repeated votes, magnitudes, eye compares
and subtrees. A kept count that is a power of two would make both halves of
some tree node the same signal, so the adder would fold, and the harness
refuses one. The worst path, from ``restart_i`` and ``enable_i`` through the
loop filter into the integrator, does not depend on the symbol count. The
trees map to two or three cells fewer than in the whole unit and gain 111 ps
and 230 ps, which is taken as a difference in mapping, since ABC stops once
the clock period is met.

``adc_cap_slice`` is ``avr_adc_cap`` with the small build's 16 sub-ADCs and
one symbol each. Its two worst paths keep their depth: the trim of a symbol
(offset, gain product, rounding and saturation) from the trim settings, and
the 16-way statistics select from ``stat_select`` to ``status_o``. Each trim
setting drives one symbol instead of five, and the trim path is 112 ps faster
for it. The per-word sum of each sub-ADC shrinks to one sample and the group
sums become 3 bits narrower, both with more than 1,800 ps of slack in the
whole unit.

``adapt_slice`` (``syn/avr_syn_adapt_slice.sv``) passes on every output of
``avr_adapt`` except the bank write of the taps past the first five
(``ADAPT_SLICE_TAPS``, the four pre-cursor taps and the main tap). Synthesis
drops the votes, totals, update arithmetic and write registers of the other
seven taps. Every sub-ADC, level and estimate and the whole register window
stay, so the worst path, from the vote totals through the sum of every
sub-ADC's trim vote, the shift and the add into the registered trim sums, is
the same, and the update of a tap has the same depth for every tap. Whole,
the unit holds 39,489 cells with the speed script, just under the 40,000 of
one layout run, and the reduced size shortens the layout. The ``adapt`` and
``adapt_slice`` figures below are not of this release's RTL. They are from
RTL whose trim range checks read the registered sums.

``chase`` is ``avr_chase`` with the product's ``TestBits`` = 3 and
``SolvedPatterns`` = 2. Most of the lane's cells are in the work done for
each test pattern. With its modules kept
(``synth-chase SYNTH_HIERARCHICAL=1``), the position match of one pattern
takes 3,740 cells and its error search 2,746, eight times each, while the
flattened lane holds 7,733 flops. In the reduced lane, pattern 0 and
pattern 7 keep their own test-pattern syndromes, locator solve, position
match over the 160 positions and error search. Patterns 1 to 6 take the error
positions and reliabilities found for pattern 7, and each keeps its own
flipped bits, weight and change count. Pattern 0 stays solved because a
pattern that shared its errors could never win against the pattern 0
priority.

The reduced lane keeps the syndromes, the whole least-reliable-bit tree over
the 160 positions with lists of three, the table lookups of all three least
reliable bits (pattern 7 flips all three), the closed-form solve, the match
of one pattern across the 160 positions with both priority trees of its
error search, the eight weights and change counts, the eight-way pick by
weight with the pattern 0 priority and the lowest-index tie rule, the
correction and all nine stages. It drops the test-pattern syndromes, solves,
matches and error searches of patterns 1 to 6. The reduced lane does not
decode correctly and is used only for layout. Its selected error positions
come from pattern 0 or pattern 7, and synthesis picks between them by the
decode flag of pattern 0 alone, so that multiplexer loses its depth (last
row below). The selected change count still passes the whole pick and an
eight-way multiplexer.

.. table:: Worst paths before placement, whole and reduced

   ===========  ==========================================  ====================  ====================
   Unit         Path                                        Whole (ps, cells on   Reduced (ps, cells
                                                            path)                 on path)
   ===========  ==========================================  ====================  ====================
   ``cdr``      ``settle_i`` to the loop integrator         +960, 30              +948, 30
   ``cdr``      ``error_i`` to the error magnitude sum      +872, 32              +800, 33
   ``cdr``      ``slice_i`` to the phase detector sum       +1,028, 29            +1,091, 30
   ``adc_cap``  trim settings to ``sample_o``               +1,049, 29            +1,160, 25
   ``adc_cap``  ``stat_select`` to ``status_o``             +1,091, 17            +1,041, 20
   ``adc_cap``  samples to the per-word sum of a sub-ADC    +2,022, 21            +2,836, 3
   ``adapt``    vote totals to a gain trim sum              +875, 45              +905, 44
   ``adapt``    vote totals to an offset trim sum           +880, 45              +941, 41
   ``adapt``    step settings to a tap                      +1,202, 44            +1,296, 38
   ``chase``    ``cw_i`` to the first half of the tree      +1,130, 29            +1,082, 30
   ``chase``    first half of the tree to L0, L1 and L2     +1,429, 32            +1,415, 33
   ``chase``    L0 to L2 to a test-pattern syndrome         +2,277, 13            +2,373, 13
   ``chase``    test-pattern syndrome to the determinant    +2,413, 13            +2,386, 12
   ``chase``    locator to the position match               +2,333, 12            +2,346, 11
   ``chase``    position match to a weight                  +1,620, 31            +1,519, 31
   ``chase``    weights to the selected change count        +1,708, 30            +1,812, 29
   ``chase``    weights to the selected error position      +1,721, 29            +2,715, 5
   ===========  ==========================================  ====================  ====================

.. table:: Unit synthesis for the reduced sizes

   ==================  ======  ===========  ==========================================
   Unit                Cells   Worst slack  Target
   ==================  ======  ===========  ==========================================
   ``cdr``, whole      53,447  +872 ps      ``synth-cdr BUILD=small``
   ``cdr_slice``       26,062  +800 ps      ``synth-cdr_slice BUILD=small``
   ``adc_cap``, whole  83,850  +1,049 ps    ``synth-adc_cap BUILD=small``
   ``adc_cap_slice``   25,396  +1,041 ps    ``synth-adc_cap_slice BUILD=small``
   ``adapt``, whole    39,489  +875 ps      ``synth-adapt BUILD=small``
   ``adapt_slice``     34,208  +905 ps      ``synth-adapt_slice BUILD=small``
   ``chase``, whole    74,707  +1,130 ps    ``synth-chase``
   ``chase``           33,847  +1,082 ps    ``synth-chase CHASE_SOLVED_PATTERNS=2``
   ==================  ======  ===========  ==========================================

Synthesis results
-----------------

Slack is the worst setup slack at 3,012 ps at the slow corner before
placement, and the register-to-register column leaves out paths that start at
an input port. The detector and decoder rows are of this release's RTL. The
equalizer row is not (first build, with the adaptation write port not yet
connected).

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
   * - ``chase``
     - 74,707
     - 10,600
     - +1,130 ps
     - ``cw_i`` reliabilities to the group register of the least-reliable-bit
       tree (first half)
     - +1,429 ps, group register to the least-reliable-bit list (second half
       of the tree)
     - ``synth-chase``

No path misses. One detector block takes 221,660 cells, below the 250,000
that a block may take at 3,012 ps by the arithmetic of the Sequence detector
document, and more than five times the 40,000 cells of one layout run. It
holds 11,733 flops and 15,285 buffers, and its synthesis takes about 70
minutes. Between the registers of its worst register-to-register path the
stage holds the add, the pairwise modulo compares, the rank pick, the
selection of the winner and its competitor, the subtraction and scaling of
their difference and the soft update of a survivor bit. The block report
lists in full only the five worst paths, which all start at ``sample_i``. In
the decoder the selection stage, from the weight registers through the pick
of eight patterns to the change count of the chosen one, has +1,708 ps.

Control units
~~~~~~~~~~~~~

The control units were synthesized whole with the large-build parameters. A
path that leaves less than 300 ps for wires is pipelined, and none does. The
adaptation row is of this release's RTL. The clock recovery, monitor and
sequencer rows are not (before the window-pair vote became ``avr_cdr_vote``,
a change that kept every register and expression of those units). Only
2,420 of the clock recovery's cells are flops, and most of the rest is the
per-symbol lookup, difference and compare of the eye count.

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
     - 93,294
     - 10,204
     - +611 ps
     - ``error_i`` to the error magnitude sum register (``u_error``)
     - +1,093 ps, register settings to the magnitude floor (``u_lock``)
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

The ABC speed script stops with an internal assertion in ABC
(``Gia_ManAppendAnd``) on the large build's ``adapt``, so that row was mapped
with the flow's area script (``ABC_AREA=1``), which gives slower logic. The
histogram clear of the monitor reaches every bin flop, and every path into a
bin flop, the clear included, has at least +1,875 ps with the buffers that
ABC inserts.

Timing correction
~~~~~~~~~~~~~~~~~

Each block's 16 votes are summed once and registered, and every window is
formed from the registered block sums in the next two cycles (Timing
correction document). The slope is formed from the slicer decisions with
seven slope taps. The gain times each tap is a control register, the window
of each block is multiplied by it in the cycle of the phase, and each symbol
then selects one, three, minus one or minus three times each block product
and adds them. The unit's limits are 400,000 cells in the large build,
flattened, and at least +300 ps of slack in both builds. Both builds were
synthesized flattened from this release's RTL with the ABC speed script and
meet the limits, in about 27 minutes (large) and 14 (small).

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

The slice for layout (``avr_tc_slice``, small build, ``Blocks`` = 1, the last
block of the word) takes the neighbouring block sums, the neighbouring
decisions and the gain-tap products as ports, because the unit forms those
products once for all blocks. It holds 37,879 cells (4,685 um2, 2,037 flops),
below the 40,000 cells of one layout run (``synth-tc_slice``). The worst
slack is +536 ps, from ``neighbour_sum_i``, and the worst
register-to-register path has +1,039 ps.

Register window
~~~~~~~~~~~~~~~

The unit constraints launch every input from a flop with 602 ps to spare,
which does not hold for the register window. ``reg_req`` is the APB input
passed on by ``avr_regs``, and ``reg_rsp`` returns through its response
multiplexer to ``prdata_o`` and ``pslverr_o``. The paths of the window are
therefore summed across the two units by ``synth-window ABC_AREA=1``
(``syn/window_sta.tcl``), which times both unit netlists in one OpenSTA run.
A term is the worst path of one unit between the ports concerned, less the
602 ps input delay at the unit boundary, or from the clock edge for a path
that starts at a flop. The sums add the 602 ps input and output delays at the
APB pins. Because every term is the worst of its unit, a sum can only
overstate a path.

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
(Interface specification, APB port).

Whole builds
~~~~~~~~~~~~

Both builds were synthesized from the final RTL of this release with
``NUM_CORES`` = 3 and the flow's ABC speed script. The time and memory below
are those of the make target under ``/usr/bin/time`` in an earlier run on
RTL that differs only in the clock recovery, and the final runs, made without
``/usr/bin/time``, ran on a machine shared with a layout, unit syntheses
and simulations at a load of 10 to 13 on 8 cores (``make synth-small`` 47 and ``make synth`` 109
min of wall time). Yosys and ABC run on one core for most of it, so the CPU
time is close to the wall time.
Identical instances are shown once with their count.

.. table::

   ======================  ==========  ==========  ============
   Target                  Wall time   CPU time    Peak memory
   ======================  ==========  ==========  ============
   ``make synth-small``    120 min     5,224 s     3.4 GB
   ``make synth``          143 min     8,509 s     5.0 GB
   ======================  ==========  ==========  ============

.. table:: Small build, ``make synth-small``

   ==========================================================  =========  ==========  ================
   Unit                                                        Cells      Area (um2)  Worst slack (ps)
   ==========================================================  =========  ==========  ================
   ``u_adc_cap``                                               84,246     10,176      +1,090
   ``u_ffe``, five groups                                      464,175    57,776      +1,327
   ``u_ffe.u_slicer``                                          103,929    11,276      +615
   ``u_slice_error``                                           29,614     3,270       +1,678
   ``u_target``                                                14,181     1,648       +226
   ``u_timing_corr`` (five estimates, correction, tap gain)    196,551    24,286      +510
   ``u_mlsd``, five blocks                                     1,493,875  180,242     +1,377
   ``u_mlsd.u_skew``                                           16,001     3,205       +1,785
   ``u_demap``                                                 7,876      998         +1,811
   ``u_cwlock`` (align, hunt, state)                           38,150     5,240       +1,631
   ``g_lane[0].u_chase``                                       119,496    15,760      +705
   ``u_cdr``                                                   55,246     6,177       +471
   ``u_adapt``                                                 60,443     7,611       +698
   ``u_seq.u_fsm``                                             1,180      163         +1,475
   ``u_mon`` (four parts)                                      37,148     5,373       +1,340
   ``u_regs``                                                  1,107      116         +1,444
   not timed (top level and glue)                              11,344
   total                                                       2,734,562  335,229     +226
   ==========================================================  =========  ==========  ================

.. table:: Large build, ``make synth``

   ==========================================================  =========  ==========  ================
   Unit                                                        Cells      Area (um2)  Worst slack (ps)
   ==========================================================  =========  ==========  ================
   ``u_adc_cap``                                               157,086    19,072      +770
   ``u_ffe``, ten groups                                       1,865,010  232,300     +1,273
   ``u_ffe.u_slicer``                                          218,055    23,796      +475
   ``u_slice_error``                                           59,948     6,593       +1,689
   ``u_target``                                                14,181     1,648       +226
   ``u_timing_corr`` (ten estimates, correction, tap gain)     388,072    47,052      +378
   ``u_mlsd``, ten blocks                                      3,018,400  361,699     +1,379
   ``u_mlsd.u_skew``                                           32,001     6,410       +1,785
   ``u_demap``                                                 13,880     1,754       +1,815
   ``u_cwlock`` (align, hunt, state)                           54,467     7,221       +1,627
   ``g_lane[0..1].u_chase``, two lanes                         239,544    31,656      +705
   ``u_cdr``                                                   96,021     10,499      +592
   ``u_adapt``                                                 92,103     11,477      +316
   ``u_seq.u_fsm``                                             1,180      163         +1,475
   ``u_mon`` (five parts)                                      50,616     7,776       +1,173
   ``u_out_delay``                                             2,755      540         +2,292
   ``u_regs``                                                  1,482      149         +1,414
   not timed (top level and glue)                              13,413
   total                                                       6,318,214  771,983     +226
   ==========================================================  =========  ==========  ================

No path has negative slack, but one unit leaves less than 300 ps for wires,
the margin below which a path is pipelined (Control units).

.. table:: Units under 300 ps of slack

   =====================================  ======  ======  ===========================================================
   Unit                                   Builds  Slack   Worst path
   =====================================  ======  ======  ===========================================================
   ``u_target``                           both    +226    Post-cursor estimate in ``cfg_i`` through an expected-value
                                                          product and sum, rounding, saturation and a pair mid-point
                                                          with its clamp into a pair threshold register
   =====================================  ======  ======  ===========================================================

The ten estimates of the timing correction in the large build range from
+391 to +939 ps. ``make synth`` stops at the netlist, because the flow's
database step after it passes 16 GB of memory on the large build.

A detector block holds 298,775 cells in the small build and 301,840 in the
large build, against 221,660 in the ``mlsd_block`` run. That run flattens the
block, so synthesis removes the survivor and reliability bits that no later
stage reads, while with the hierarchy kept every stage module keeps all its
outputs. The figure against the 250,000-cell limit of a block is the
flattened one, and the kept hierarchy is what a layout of the whole lane would
start from.

Layout of the small build
-------------------------

``make pnr`` takes the small build (``BUILD`` = ``small``, which sets
``avr_pkg::BUILD_SMALL``) through the stock flow unit by unit, from synthesis
to the routed and extracted block, with the same ``syn/config.mk`` and
``syn/avr_units.sdc`` as unit synthesis. A run passes when every net is
routed, the detailed router leaves no violation, and neither setup nor hold
slack is negative at the slow (WC) or the fast (BC) corner, timed with the
parasitics extracted from the routed block. The flow's ABC speed script maps
the netlist to the WC cells with the clock period as its delay target, and
the repair steps after placement, clock tree synthesis and global routing
size and buffer against both corners.

.. table:: Layout settings (``syn/config.mk``)

   ==========================  ====================  ============================================================
   Variable                    Value                 Reason
   ==========================  ====================  ============================================================
   ``CORE_UTILIZATION``        40, and 25 for        Room for the hold buffers and for the pins of the wide unit
                               ``regs`` and          ports. At 40 the register block's die edge holds 708 pin
                               ``cwlock``            positions for its 889 pins, and the codeword lock's first
                                                     detailed routing pass left 12,102 violations although global
                                                     routing had no overflow.
   ``PLACE_DENSITY_LB_ADDON``  0.20                  Spreads the cells above the placer's lowest density for
                                                     routing
   ``HOLD_SLACK_MARGIN``       20 ps                 Hold repair works to +20 ps on estimated parasitics, so that
                                                     the extracted slack after routing stays positive
   ``CORNERS``                 WC BC                 Slow corner for setup, fast corner for hold, both checked
                                                     for both
   ==========================  ====================  ============================================================

``make pnr`` runs the units one after another and prints one table,
``make -f syn/Makefile pnr-<unit>`` runs one unit and prints its row, and
``pnr-report`` prints the table of the runs that exist. Results go to
``build/pnr`` unless ``PNR_BUILD`` names another folder. A unit that stops in
the flow does not stop the next one, and the table shows it as stopped. The
target fails when any unit stops or misses. The table comes from
``syn/pnr_report.py``, which reads the synthesis statistics, the detailed
router's violation count and the final cell count and area, then loads the
final database with its extracted parasitics in OpenROAD and times it at each
corner, because the flow's own metrics hold only the worse of the two. A
signal net of two or more pins that has no wire counts as not routed. To run
a unit again after an RTL change, its folders under ``build/pnr`` are removed
first.

Every unit has a passing run. ``cwlock`` ran from RTL whose aligner window was still written
out in the aligner and the hunt, and the package function that now serves
both gives the same window and cycle count in both builds, so the logic is
the same. Cells after layout include the clock tree, the hold and repair
buffers and the tap cells. DRC is the detailed router's violation count, Min
the run time in minutes (the sum of the flow steps), and the total negative
slack is 0 at both corners in every row. The runs used two threads
(``NUM_CORES=2``) for ``seq``, ``regs``, ``ffe_slice``, ``mlsd_pair``,
``skew``, ``slice_error`` and ``cdr_slice``, four for ``mon`` and
``adc_cap_slice``, and three for the others.

.. table:: Results, ``make pnr``, worst slack in ps at each corner

   =================  ===========  ============  ==========  ================  ===  ========  =======  ========  =======  ===
   Unit               Synth cells  Layout cells  Area (um2)  Routed nets       DRC  WC setup  WC hold  BC setup  BC hold  Min
   =================  ===========  ============  ==========  ================  ===  ========  =======  ========  =======  ===
   ``seq``            1,737        2,288         278         2,169 of 2,169    0    +1,206    +26      +1,527    +26      16
   ``ffe_slice``      10,536       12,202        1,389       12,129 of 12,129  0    +741      +28      +1,650    +23      32
   ``mlsd_pair``      11,383       12,436        1,445       11,923 of 11,923  0    +1,258    +17      +1,884    +23      36
   ``mlsd_stage``     11,483       15,220        1,797       15,295 of 15,295  0    +887      +16      +2,036    +19      67
   ``regs``           1,038        1,759         154         2,167 of 2,167    0    +1,185    +30      +1,519    +30      7
   ``demap``          7,353        10,076        1,110       10,396 of 10,396  0    +1,502    +27      +1,994    +26      34
   ``target``         13,694       15,385        1,690       14,708 of 14,708  0    +75       +25      +1,332    +26      59
   ``skew``           16,001       27,797        3,964       26,962 of 26,962  0    +1,603    +18      +1,746    +19      65
   ``slice_error``    15,198       16,772        1,794       16,563 of 16,563  0    +1,405    +14      +1,937    +16      57
   ``chase``          33,847       36,510        5,665       35,311 of 35,311  0    +876      +20      +1,713    +20      72
   ``cdr_slice``      26,062       27,711        3,154       27,150 of 27,150  0    +612      +25      +1,491    +21      83
   ``adapt_slice``    39,031       45,413        5,629       44,099 of 44,099  0    +395      +26      +1,348    +23      198
   ``mon``            34,607       44,851        5,758       43,976 of 43,976  0    +1,111    +19      +1,549    +15      111
   ``adc_cap_slice``  25,396       28,433        3,432       27,564 of 27,564  0    +770      +26      +1,327    +23      56
   ``cwlock``         37,977       46,442        5,653       44,576 of 44,576  0    +1,334    +23      +1,888    +21      68
   ``tc_slice``       37,879       41,244        4,864       40,109 of 40,109  0    +137      +18      +1,313    +18      60
   =================  ===========  ============  ==========  ================  ===  ========  =======  ========  =======  ===

On the codeword lock the detailed router started from 11,086 violations after
its first pass and cleared them in later passes. At 25 % utilization the
placer works at a density of 0.45 on that unit (0.59 at 40 %), and 27 % of
the M2 and M3 tracks are in use after global routing.

.. table:: Worst paths after layout, WC

   ===============  ========================================  ========================================================
   Unit             Worst setup path                          Notes
   ===============  ========================================  ========================================================
   ``ffe_slice``    Input port to a slicer output register,   Worst register-to-register path ends at the same
                    +741 ps                                   registers, +1,004 ps
   ``mlsd_pair``    To a branch metric register, +1,258 ps    Worst register-to-register path at the two-step merge
                                                              register, +1,564 ps
   ``target``       To a ``target_o`` register, +75 ps        +634 ps before placement in the whole small build (area
                                                              script)
   ``slice_error``  ``slice_i`` to an ``error_o`` register,
                    +1,405 ps
   ``chase``        ``cw_i`` to the group index register,     ``TestBits`` = 3 and ``SolvedPatterns`` = 2, +1,082 ps
                    +876 ps                                   before placement. Worst register-to-register path from
                                                              the group register to the least-reliable-bit list,
                                                              +992 ps
   ``skew``         Recovery of a flop from ``rst_ni``,       A delay line of 7,360 flops with no logic between them.
                    +1,603 ps                                 Worst data path ``eq_i`` to ``sample_o``, +1,671 ps.
                                                              Hold repair added 1,764 buffers for 883 endpoints under
                                                              the 20 ps margin, and the router cleared its 5,523
                                                              starting violations in its fifth iteration
   ``cdr_slice``    Register settings to the magnitude        Before placement the worst path was ``error_i`` to
                    floor, +612 ps at WC                      the error magnitude sum, +800 ps
   ===============  ========================================  ========================================================

.. table:: Clock insertion delay of the routed trees

   =================  ==========  ==========
   Unit               WC (ps)     BC (ps)
   =================  ==========  ==========
   ``demap``          117 to 138  64 to 80
   ``mlsd_stage``     150 to 182  84 to 104
   ``target``         117 to 143  65 to 85
   ``skew``           179 to 220  105 to 132
   ``slice_error``    132 to 155  76 to 94
   ``chase``          209 to 254  125 to 151
   ``ffe_slice``      117 to 136  67 to 80
   ``seq``            112 to 127  57 to 66
   ``regs``           75 to 84    38 to 43
   ``mlsd_pair``      118 to 136  66 to 78
   =================  ==========  ==========

The clock insertion delays of ``cdr_slice``, ``adapt_slice``,
``adc_cap_slice``, ``mon``, ``cwlock`` and ``tc_slice`` were not read.

``make -f syn/Makefile pnr-netlist-<unit>`` runs the routed netlist
(``6_final.v``) in Icarus Verilog with the platform's RVT cell models
(``syn/netlist_check.py``). Every flop starts unknown, the resets are held low
for 4 cycles and released, and every other input takes a random value in each
of 204 cycles. The check fails when an output still has an unknown bit in the
second half of the 200 cycles after the release. It ignores cell delays and
checks no output value. The routed netlists of all sixteen units pass
(``pnr-netlist-<unit>``). Every output of every unit but ``tc_slice`` is known
already when the reset is released, and ``tc_slice``
leaves the reset with every control output known. The check of each unit but
``tc_slice`` took under 40 s and 0.6 GB.

The wall time and peak memory below are those of the whole ``pnr-<unit>``
target under ``/usr/bin/time``, and they set how many layouts can share the
machine.

.. table:: Wall time and peak memory of ``make pnr``

   ==============================================================  ===============  =========================
   Target                                                          Wall time (min)  Peak resident memory (GB)
   ==============================================================  ===============  =========================
   ``pnr-seq``                                                     16.7             1.5
   ``pnr-regs``                                                    7.8              1.4
   ``pnr-ffe_slice``                                               32.8             3.9
   ``pnr-mlsd_pair``                                               37.3             4.0
   ``pnr-skew``                                                    65.6             7.6
   ``pnr-slice_error``                                             58.4             4.9
   ``pnr-chase``, three threads                                    73.0             12.0
   ``pnr-cdr_slice``, three threads, beside two syntheses          83               8.1
   ``pnr-adc_cap_slice``, four threads                             57.0             8.6
   ``pnr-adapt_slice``, three threads                              199.3            13.2
   ``pnr-cwlock``, three threads                                   68.8             16.7
   ``pnr-tc_slice``, three threads                                 60               11.9
   ``pnr-mon``, four threads                                       111.3            12.9
   ==============================================================  ===============  =========================

Threads are two unless the row says otherwise. The ``cwlock`` run was held
after global routing until the machine had memory for the router, and its
wall time leaves out that wait. The ``seq`` and ``adapt_slice`` runs of this
release shared the machine with simulations at a load of 10 to 16 on 8
cores, which is why they took longer than the earlier runs of the same
units.

Not run
-------

- The flow's database step after ``make synth`` on the large build, and a
  timing run over either whole build.
- The large build's adaptation unit with the ABC speed script, which stops
  in ABC. The small build's unit maps with it (39,489 cells, +875 ps,
  ``synth-adapt BUILD=small``).
- The clock recovery, the monitor and the sequencer on their own on this
  release's RTL, and the large build's adaptation unit on its own since its
  last change. They are timed inside both whole builds.
- ``synth-timing_corr_parts`` on this release's RTL.
- The whole equalizer and the whole detector on their own. They are timed
  inside the whole builds.
- The layout of the decoder lane at the product size (74,707 cells). The
  laid-out lane has the locator, position match and error search of two of
  its eight test patterns only.
- The equalizer slice with the adaptation write port connected, on this
  release's RTL.
- The detector block with resource sharing, which did not finish its
  sharing pass flat or with the pair and stage modules kept.
