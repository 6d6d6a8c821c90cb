[gold]
read_slang gold/rtl/pkg/tk_pkg.sv gold/rtl/pkg/tk_coef_pkg.sv tk_coef_words.sv --top tk_coef_words
prep -top tk_coef_words

[gate]
read_slang gate/rtl/pkg/tk_pkg.sv gate/rtl/pkg/tk_coef_pkg.sv tk_coef_words.sv --top tk_coef_words
prep -top tk_coef_words

[collect *]
group *

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
