# =============================================================================
# tb_opt.mk : compiler options of the top-level simulation
# =============================================================================
# The testbench's initial process becomes one coroutine of about 180k lines
# of C++, which takes half an hour at -O2, so testbench files build at -O0 and
# without the precompiled header, which is specific to the optimization level.
# The design builds at TB_OPT of tb.mk.
Vtb_top_tb_top%.o: override OPT_FAST := -O0
Vtb_top_tb_top%.o: override VK_PCH_I_FAST := -include Vtb_top__pch.h
Vtb_top_mzd_axi%.o: override OPT_FAST := -O0
Vtb_top_mzd_axi%.o: override VK_PCH_I_FAST := -include Vtb_top__pch.h
Vtb_top_tb_axil%.o: override OPT_FAST := -O0
Vtb_top_tb_axil%.o: override VK_PCH_I_FAST := -include Vtb_top__pch.h
