# =============================================================================
# ingress.sby : mzd_ingress proofs with two cells
# =============================================================================

[tasks]
prove
cover
sender

[options]
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 16
sender: mode prove
sender: depth 12

[engines]
prove: smtbmc yices
cover: smtbmc yices
sender: smtbmc yices

[script]
prove: read_slang mzd_pkg.sv mzd_fifo.sv mzd_ram_sp.sv mzd_rr_arb.sv mzd_ingress_hdr_decode.sv mzd_ingress_header.sv mzd_ingress_cell.sv mzd_ingress_credit.sv mzd_ingress_banks.sv mzd_ingress_rdport.sv mzd_ingress.sv formal_live.sv ingress_formal.sv --top ingress_formal
cover: read_slang mzd_pkg.sv mzd_fifo.sv mzd_ram_sp.sv mzd_rr_arb.sv mzd_ingress_hdr_decode.sv mzd_ingress_header.sv mzd_ingress_cell.sv mzd_ingress_credit.sv mzd_ingress_banks.sv mzd_ingress_rdport.sv mzd_ingress.sv formal_live.sv ingress_formal.sv --top ingress_formal
sender: read_slang -G CheckSender=1 mzd_pkg.sv mzd_fifo.sv mzd_ram_sp.sv mzd_rr_arb.sv mzd_ingress_hdr_decode.sv mzd_ingress_header.sv mzd_ingress_cell.sv mzd_ingress_credit.sv mzd_ingress_banks.sv mzd_ingress_rdport.sv mzd_ingress.sv formal_live.sv ingress_formal.sv --top ingress_formal
prep -top ingress_formal
setundef -undriven -anyseq

[files]
rtl/pkg/mzd_pkg.sv
rtl/common/mzd_fifo.sv
dv/formal/common/mzd_ram_sp.sv
rtl/common/mzd_rr_arb.sv
rtl/ingress/mzd_ingress_hdr_decode.sv
rtl/ingress/mzd_ingress_header.sv
rtl/ingress/mzd_ingress_cell.sv
rtl/ingress/mzd_ingress_credit.sv
rtl/ingress/mzd_ingress_banks.sv
rtl/ingress/mzd_ingress_rdport.sv
rtl/ingress/mzd_ingress.sv
dv/formal/common/formal_live.sv
dv/formal/ingress/ingress_formal.sv
