+incdir+..
../rjec_delay.sv
../rjec_crc64.sv
../rjec_cand_pkg.sv
../rjec_cand_framer.sv
../rjec_dr2.sv
../rjec_trig_rom.sv
../rjec_apb_access.sv
../rjec_fault_counters.sv
../rjec_ram_1r1w.sv
rjec_menu_pkg.sv
rjec_menu_cosh_rom.sv
rjec_menu_front.sv
rjec_menu_sums.sv
rjec_menu_pair_cell.sv
rjec_menu_pairs.sv
rjec_menu_decision.sv
rjec_menu_rates.sv
rjec_menu_line.sv
rjec_menu_regs.sv
rjec_menu_top.sv
