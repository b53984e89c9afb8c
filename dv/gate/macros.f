dv/gate/RM_IHPSG13_2P_256x32_c2_bm_bist.sv
