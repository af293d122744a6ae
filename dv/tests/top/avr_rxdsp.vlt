`verilator_config

// shifter levels, one variable per level
split_var -module "avr_cwlock_hunt" -var "level"
