[gold]
read_verilog -I gold/rtl gold/rtl/rpk_expseq_bits.v gold/rtl/rpk_expseq_prog.v gold/rtl/rpk_expseq_run.v
prep -flatten -top rpk_expseq_run
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -zinit -w rpk_expseq_run
memory_map
opt_clean
select -assert-count 1 w:rest_reg
select -set fanout w:rest_reg %co*
select -assert-min 1 o:* @fanout %i
delete -port o:* @fanout %d
opt_clean

[gate]
read_verilog -I gate/rtl gate/rtl/rpk_expseq_bits.v gate/rtl/rpk_expseq_prog.v gate/rtl/rpk_expseq_run.v
prep -flatten -top rpk_expseq_run
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -zinit -w rpk_expseq_run
memory_map
opt_clean
select -assert-count 1 w:rest_reg
select -set fanout w:rest_reg %co*
select -assert-min 1 o:* @fanout %i
delete -port o:* @fanout %d
opt_clean

[match *]
gold-nomatch rest_reg
gold-nomatch held_odd
gold-nomatch parity_split_reg
gold-nomatch state_reg
gold-nomatch state_n_reg
gold-nomatch state_next
gold-nomatch running
gold-nomatch fetch

[strategy sat]
use sat
depth 2

[strategy pdr]
use sby
engine abc pdr
xprop off
