+incdir+common
pkg/avr_pkg.sv
chase/avr_bch_pkg.sv
common/avr_reset_sync.sv
common/avr_delay_line.sv
-F regs/regs.f
-F seq/seq.f
-F adc_cap/adc_cap.f
-F ffe/ffe.f
-F tc/tc.f
-F adapt/adapt.f
-F cdr/cdr.f
-F mlsd/mlsd.f
-F demap/demap.f
-F cwlock/cwlock.f
-F chase/chase.f
-F mon/mon.f
top/avr_rxdsp.sv
