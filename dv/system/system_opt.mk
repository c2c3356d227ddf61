# =============================================================================
# system_opt.mk : compiler options of the loop simulation
# =============================================================================
# Testbench files build at -O0 and without the precompiled header, which is
# specific to the optimization level. The design builds at -O2.
Vtb_loop_tb_loop%.o: override OPT_FAST := -O0
Vtb_loop_tb_loop%.o: override VK_PCH_I_FAST := -include Vtb_loop__pch.h
Vtb_loop_mzd_axi%.o: override OPT_FAST := -O0
Vtb_loop_mzd_axi%.o: override VK_PCH_I_FAST := -include Vtb_loop__pch.h
