[gold]
read_verilog -I gold/rtl gold/rtl/rpk_expseq_bits.v gold/rtl/rpk_expseq_prog.v gold/rtl/rpk_expseq_run.v gold/rtl/rpk_expseq.v
prep -top rpk_expseq
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -zinit -w rpk_expseq
flatten
memory_map
opt_clean
select -assert-count 1 w:bits_t_reg
select -set fanout w:bits_t_reg %co*
select -assert-min 1 o:* @fanout %i
delete -port o:* @fanout %d
opt_clean

[gate]
read_verilog -I gate/rtl gate/rtl/rpk_expseq_bits.v gate/rtl/rpk_expseq_prog.v gate/rtl/rpk_expseq_run.v gate/rtl/rpk_expseq.v
prep -top rpk_expseq
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -zinit -w rpk_expseq
flatten
memory_map
opt_clean
select -assert-count 1 w:bits_t_reg
select -set fanout w:bits_t_reg %co*
select -assert-min 1 o:* @fanout %i
delete -port o:* @fanout %d
opt_clean

[match *]
gold-nomatch bits_t_reg
gold-nomatch swap_t
gold-nomatch state_reg
gold-nomatch step_reg
gold-nomatch state_next
gold-nomatch step_next
gold-nomatch ladder
gold-nomatch issue

[strategy sat]
use sat
depth 2

[strategy pdr]
use sby
engine abc pdr
xprop off
