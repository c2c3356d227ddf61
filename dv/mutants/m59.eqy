# =============================================================================
# m59.eqy : the saturated Q magnitude of mzd_ldpc_cnu is unchanged by m59
# =============================================================================
# At q_abs equal to MagMax both forms select MagMax.

[gold]
read_slang gold/ldpc/mzd_ldpc_pkg.sv gold/ldpc/mzd_ldpc_cnu.sv --top mzd_ldpc_cnu
prep -top mzd_ldpc_cnu

[gate]
read_slang rtl/ldpc/mzd_ldpc_pkg.sv rtl/ldpc/mzd_ldpc_cnu.sv --top mzd_ldpc_cnu
prep -top mzd_ldpc_cnu

[strategy sby]
use sby
depth 5
engine smtbmc bitwuzla
