// Verilator's gate pass takes five to ten minutes on this testbench, against
// under a minute for the rest of its conversion, so it is turned off
-fno-gate
dv/unit/tot_hist/tb_tot_hist.sv
