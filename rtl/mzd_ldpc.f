rtl/ldpc/mzd_ldpc_pkg.sv
rtl/common/mzd_fifo.sv
rtl/common/mzd_ram_sp.sv
rtl/common/mzd_ram_1r1w.sv
rtl/common/mzd_rst_sync.sv
rtl/ldpc/mzd_ldpc_bg_rom.sv
rtl/ldpc/mzd_ldpc_shift.sv
rtl/ldpc/mzd_ldpc_rotate.sv
rtl/ldpc/mzd_ldpc_cnu.sv
rtl/ldpc/mzd_ldpc_seq.sv
rtl/ldpc/mzd_ldpc_core.sv
rtl/ldpc/mzd_ldpc_walk.sv
rtl/ldpc/mzd_ldpc_k0.sv
rtl/ldpc/mzd_ldpc_ratedm.sv
rtl/ldpc/mzd_ldpc_crc.sv
rtl/ldpc/mzd_ldpc_egress.sv
rtl/ldpc/mzd_ldpc_banks.sv
rtl/ldpc/mzd_ldpc_decode.sv
rtl/ldpc/mzd_ldpc_ingress.sv
rtl/ldpc/mzd_ldpc_csr.sv
rtl/ldpc/mzd_ldpc_top.sv
