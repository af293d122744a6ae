avr_adc_cap.sv
