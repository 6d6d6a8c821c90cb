[gold]
read_slang gold/rtl/pkg/tk_pkg.sv gold/rtl/lib/tk_secded_pkg.sv gold/rtl/lib/tk_secded_enc.sv tk_secded_widths.sv --top tk_secded_widths
prep -top tk_secded_widths

[gate]
read_slang gate/rtl/pkg/tk_pkg.sv gate/rtl/lib/tk_secded_pkg.sv gate/rtl/lib/tk_secded_enc.sv tk_secded_widths.sv --top tk_secded_widths
prep -top tk_secded_widths

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
