[gold]
read_verilog -I gold/rtl gold/rtl/rpk_wordmac.v
prep -flatten -top rpk_wordmac
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -zinit -w rpk_wordmac
memory_map
opt_clean
select -assert-count 1 w:sum_high_reg
select -set fanout w:sum_high_reg %co*
select -assert-min 1 o:* @fanout %i
delete -port o:* @fanout %d
opt_clean

[gate]
read_verilog -I gate/rtl gate/rtl/rpk_wordmac.v
prep -flatten -top rpk_wordmac
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -zinit -w rpk_wordmac
memory_map
opt_clean
select -assert-count 1 w:sum_high_reg
select -set fanout w:sum_high_reg %co*
select -assert-min 1 o:* @fanout %i
delete -port o:* @fanout %d
opt_clean

[match *]
gold-nomatch sum_high_reg
gold-nomatch high_reg
gold-nomatch carry_sum
gold-nomatch valid_reg

[strategy sat]
use sat
depth 2

[strategy pdr]
use sby
engine abc pdr
xprop off
