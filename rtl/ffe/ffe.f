avr_target.sv
avr_ffe_slicer.sv
avr_ffe.sv
