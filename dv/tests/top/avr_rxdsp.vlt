`verilator_config

// shifter levels, one variable per level
split_var -module "avr_cwlock_hunt" -var "level"
split_var -module "avr_cwlock_align" -var "block_level"
split_var -module "avr_cwlock_align" -var "sym_level"
