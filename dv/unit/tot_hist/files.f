dv/unit/tot_hist/tb_tot_hist.sv
