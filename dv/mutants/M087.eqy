[gold]
read_slang gold/rtl/pkg/tk_pkg.sv tk_reset_words.sv --top tk_reset_words
prep -top tk_reset_words

[gate]
read_slang gate/rtl/pkg/tk_pkg.sv tk_reset_words.sv --top tk_reset_words
prep -top tk_reset_words

[collect *]
group *

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
