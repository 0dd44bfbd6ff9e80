# =============================================================================
# M16.eqy : lookup hit way with an all-ones default
# =============================================================================

# The replacement arrays are written with a way that is only meaningful while
# the write is enabled. eqy pairs memory write ports whole, so the write data
# of each port with a variable address is masked with its own enable first,
# which leaves the contents unchanged, and the enable is buffered so that the
# mask keeps the logic that drives it.
[script]
design -push
read_verilog -sv <<EOT
(* techmap_celltype = "$memwr_v2" *)
module mask_memwr (CLK, EN, ADDR, DATA);
parameter MEMID = "";
parameter ABITS = 8;
parameter WIDTH = 8;
parameter CLK_ENABLE = 0;
parameter CLK_POLARITY = 0;
parameter PORTID = 0;
parameter PRIORITY_MASK = 0;
input CLK;
input [WIDTH-1:0] EN;
input [ABITS-1:0] ADDR;
input [WIDTH-1:0] DATA;
parameter _TECHMAP_CONSTMSK_ADDR_ = 0;
wire _TECHMAP_FAIL_ = &_TECHMAP_CONSTMSK_ADDR_;
wire [WIDTH-1:0] en_port = EN | {WIDTH{1'b0}};
wire [WIDTH-1:0] data_port = DATA & EN;
\$__memwr_masked #(.MEMID(MEMID), .ABITS(ABITS), .WIDTH(WIDTH), .CLK_ENABLE(CLK_ENABLE), .CLK_POLARITY(CLK_POLARITY), .PORTID(PORTID), .PRIORITY_MASK(PRIORITY_MASK)) _TECHMAP_REPLACE_ (.CLK(CLK), .EN(en_port), .ADDR(ADDR), .DATA(data_port));
endmodule
EOT
design -stash mask_map
design -pop
memory_unpack saw_tc_lookup/u_repl.*
techmap -map %mask_map
chtype -map \$__memwr_masked $memwr_v2
memory_collect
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

# SAT proves most partitions within its time limit. The response register and
# the replacement state fall to PDR, which finds the invariant that ties the
# response way to a hit.
[strategy sat]
use sat
depth 5
timeout 10

[strategy pdr]
use sby
engine abc pdr
