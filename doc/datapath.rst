Data path
=========

The payload path is a fixed pipeline without stalls. Every unit passes one
full word per cycle to the next, as an array of per-symbol packed structs from
``avr_pkg``. This document gives the timing contract between the units. The
arithmetic inside each unit is in its own document.

Word timing
-----------

Take the ADC word presented on ``adc_i`` in cycle j, and let N be the number
of symbols per word. ADC symbol index ``jN + i`` is sample i of that word.

.. list-table::
   :header-rows: 1

   * - Signal
     - Unit
     - Seen in cycle
     - Symbol at position i
   * - ``cap_sample``
     - ``avr_adc_cap``
     - j+2
     - ``jN + i``
   * - ``eq_sample``
     - ``avr_ffe``
     - j+4
     - ``jN + i - 4``
   * - ``eq_slice``
     - ``avr_ffe``
     - j+5
     - ``jN + i - 4``
   * - ``slice_error``
     - ``avr_slice_error``
     - j+6
     - ``jN + i - 4``
   * - ``pi_code_o`` update
     - ``avr_cdr``
     - j+8 at the latest
     - (loop)
   * - ``tc_sample``
     - ``avr_timing_corr``
     - j+10 (large), j+11 (small)
     - ``jN + i - 4``
   * - ``det_sym``
     - ``avr_mlsd``
     - j+29 (large), j+30 (small)
     - ``jN + i - 12``
   * - ``demap_bits``
     - ``avr_demap``
     - j+30 (large), j+31 (small)
     - ``jN + i - 12``
   * - ``aligned_cw``
     - ``avr_cwlock``
     - j+34 (large), j+36 and j+37 (small)
     - codeword pair starting in ADC word j
   * - ``dec_result``
     - ``avr_chase``
     - j+43 (large), j+45 and j+46 (small)
     - the same pair
   * - payload
     - top
     - j+48 (large), j+48 and j+49 (small)
     - the same pair

The equalizer and the detector shift their output by a fixed number of
symbols (4 and 8) instead of waiting a word for their pre-cursor and
look-ahead symbols. The aligner therefore keeps one more word than a pair
needs, so that every offset leaves at the same cycle.

The timing correction does not shift the word. Its latency is
``timing_corr_latency(BUILD)`` in ``avr_pkg``, 6 cycles in the large build
and 7 in the small build, whether the correction is on or off. Its window
looks one word ahead in the large build and two in the small build, which
is where the extra cycle goes. The delay line after the decoders gives up
the same cycles, and one more for the register inside the aligner's
rotation (5 cycles remain in the large build and 3 in the small build), so
the payload latency stays 48 cycles. Every unit after the
correction that places pair boundaries by the word parity (``avr_demap``,
``avr_cwlock``) or meets the slicer words again (``avr_mon``) derives its
timing from ``det_latency(BUILD)`` in ``avr_pkg``, the number of cycles
from the ADC word to ``det_sym``. The slicer, the clock recovery and adaptation work on the
uncorrected ``eq_sample`` and ``eq_slice`` words, so the clock recovery loop
is unchanged.

Resets
------

Two resets reach the units, both active low and asynchronous, both released
through ``avr_reset_sync``.

.. list-table::
   :header-rows: 1

   * - Reset
     - Clears
   * - ``hw_rst_n``
     - everything, including registers, FFE banks and the interpolator code
   * - ``dp_rst_n``
     - data-path and control state, also asserted while ``CTRL.DP_RESET``
       is set

Units that hold configuration (``avr_ffe`` banks) or the interpolator code
(``avr_cdr``) take both.

Register windows
----------------

``avr_regs`` decodes the APB port and keeps the registers of the block's own
window. A unit that keeps registers of its own gets the access as a
``reg_req_t`` broadcast and answers with a ``reg_rsp_t`` in the same cycle.

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``reg_req_t.read``, ``write``
     - An APB access phase outside the hardware reset, read or write. A unit
       that owns the address performs a write at the edge that ends the
       cycle.
   * - ``reg_req_t.addr``
     - Word address, ``paddr_i[11:2]``.
   * - ``reg_req_t.wdata``, ``strb``
     - Write data and byte strobes.
   * - ``reg_rsp_t.hit``
     - The address is mapped in the unit. Driven from the address alone.
   * - ``reg_rsp_t.error``
     - The access is refused (a write to a read-only register, or to a value
       that adaptation owns). Meaningful only with ``hit``.
   * - ``reg_rsp_t.rdata``
     - Read data, zero unless ``hit``.

At most one unit, or the register block itself, maps any address. An
address that nobody maps answers ``pslverr_o``.
