# M163 loads the sample-correction step in every cycle instead of only in
# the cycle after tick_d[3]. The integrator reads the step only when
# tick_d[4] is set, which is the cycle after tick_d[3], so it sees the same
# value. The step bits (15 to 37 of each channel's word of 81 bits) and
# tick_d[4] (bit 24 of the common word) stay unmatched, so that each proof
# holds the step and the tick delay as state of its own. Large build
# (NUM_CH = 8).

[options]
splitnets on

[gold]
read_slang -F gold/rtl/tk_dpc.f --top tk_dpwm_mixer
prep -top tk_dpwm_mixer

[gate]
read_slang -F gate/rtl/tk_dpc.f --top tk_dpwm_mixer
prep -top tk_dpwm_mixer

[match *]
gold-nomatch /(chan_d|chan_bits_q|chan_q)\[(15|16|17|18|19|20|21|22|23|24|25|26|27|28|29|30|31|32|33|34|35|36|37|96|97|98|99|100|101|102|103|104|105|106|107|108|109|110|111|112|113|114|115|116|117|118|177|178|179|180|181|182|183|184|185|186|187|188|189|190|191|192|193|194|195|196|197|198|199|258|259|260|261|262|263|264|265|266|267|268|269|270|271|272|273|274|275|276|277|278|279|280|339|340|341|342|343|344|345|346|347|348|349|350|351|352|353|354|355|356|357|358|359|360|361|420|421|422|423|424|425|426|427|428|429|430|431|432|433|434|435|436|437|438|439|440|441|442|501|502|503|504|505|506|507|508|509|510|511|512|513|514|515|516|517|518|519|520|521|522|523|582|583|584|585|586|587|588|589|590|591|592|593|594|595|596|597|598|599|600|601|602|603|604)\]/
gold-nomatch /g_equal\[\d+\]\.u_equal_tmr\.(d|q|next|voted|copy[012]_q)\[(15|16|17|18|19|20|21|22|23|24|25|26|27|28|29|30|31|32|33|34|35|36|37)\]/
gold-nomatch /g_equal\[\d+\]\.next(\[\d+\])?/
gold-nomatch /(common_d|common_bits_q|common_q)\[24\]/
gold-nomatch /u_common_tmr\.(d|q|next|voted|copy[012]_q)\[24\]/
gate-nomatch /(chan_d|chan_bits_q|chan_q)\[(15|16|17|18|19|20|21|22|23|24|25|26|27|28|29|30|31|32|33|34|35|36|37|96|97|98|99|100|101|102|103|104|105|106|107|108|109|110|111|112|113|114|115|116|117|118|177|178|179|180|181|182|183|184|185|186|187|188|189|190|191|192|193|194|195|196|197|198|199|258|259|260|261|262|263|264|265|266|267|268|269|270|271|272|273|274|275|276|277|278|279|280|339|340|341|342|343|344|345|346|347|348|349|350|351|352|353|354|355|356|357|358|359|360|361|420|421|422|423|424|425|426|427|428|429|430|431|432|433|434|435|436|437|438|439|440|441|442|501|502|503|504|505|506|507|508|509|510|511|512|513|514|515|516|517|518|519|520|521|522|523|582|583|584|585|586|587|588|589|590|591|592|593|594|595|596|597|598|599|600|601|602|603|604)\]/
gate-nomatch /g_equal\[\d+\]\.u_equal_tmr\.(d|q|next|voted|copy[012]_q)\[(15|16|17|18|19|20|21|22|23|24|25|26|27|28|29|30|31|32|33|34|35|36|37)\]/
gate-nomatch /g_equal\[\d+\]\.next(\[\d+\])?/
gate-nomatch /(common_d|common_bits_q|common_q)\[24\]/
gate-nomatch /u_common_tmr\.(d|q|next|voted|copy[012]_q)\[24\]/

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
