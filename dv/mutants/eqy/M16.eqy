# =============================================================================
# M16.eqy : lookup hit way with an all-ones default
# =============================================================================

# The replacement rows of every set are read at once, as read ports of one
# memory per array. eqy pairs those ports by position, and their order
# differs between the two designs, so the arrays are mapped to one register
# per row, which is paired by its own name.
[script]
memory_map saw_tc_lookup/u_repl.*
opt_clean

# Decision nets that carry the changed way, and the nets that qualify them,
# stay inside their partitions
[match *]
gold-nomatch u_repl.i_*
gold-nomatch u_repl.age_row_nxt
gold-nomatch hit*
gold-nomatch access*
gold-nomatch inval
gold-nomatch install
gold-nomatch read_data
gold-nomatch data_*
gold-nomatch s3_nxt
gold-nomatch s3_r
gold-nomatch rsp_data

# Every bit of a RAM port or of the replacement state would otherwise be a
# partition of its own
[collect *]
group g_data*
group g_tag*
group tag_*
group u_repl*
group o_*
group s1_r*
group s2_r*

# SAT proves most partitions within its time limit. The outputs and the data
# arrays fall to PDR.
[strategy sat]
use sat
depth 5
timeout 10

[strategy pdr]
use sby
engine abc pdr
