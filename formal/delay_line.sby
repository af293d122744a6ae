[tasks]
depth0
depth1
depth5

[options]
mode prove
timeout 120

[engines]
abc pdr

[script]
depth0: read_slang -D FORMAL -G Width=3 -G Depth=0 rtl/common/avr_delay_line.sv avr_delay_line_fv.sv --top avr_delay_line_fv
depth1: read_slang -D FORMAL -G Width=3 -G Depth=1 rtl/common/avr_delay_line.sv avr_delay_line_fv.sv --top avr_delay_line_fv
depth5: read_slang -D FORMAL -G Width=3 -G Depth=5 rtl/common/avr_delay_line.sv avr_delay_line_fv.sv --top avr_delay_line_fv
prep -top avr_delay_line_fv

[files]
rtl ../rtl
avr_delay_line_fv.sv
