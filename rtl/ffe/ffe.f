avr_target.sv
avr_ffe_group.sv
avr_ffe_slicer_group.sv
avr_ffe_slicer.sv
avr_ffe.sv
