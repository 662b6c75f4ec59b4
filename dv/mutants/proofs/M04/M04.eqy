[gold]
read_verilog -I gold/rtl gold/rtl/rpk_mul16.v gold/rtl/rpk_wordmac.v gold/rtl/rpk_const.v
prep -top rpk_const
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -zinit -w rpk_const
blackbox rpk_wordmac
memory_map
opt_clean
select -assert-count 1 w:a_reg
select -set fanout w:a_reg %co*
select -assert-min 1 o:* @fanout %i
delete -port o:* @fanout %d
opt_clean

[gate]
read_verilog -I gate/rtl gate/rtl/rpk_mul16.v gate/rtl/rpk_wordmac.v gate/rtl/rpk_const.v
prep -top rpk_const
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -zinit -w rpk_const
blackbox rpk_wordmac
memory_map
opt_clean
select -assert-count 1 w:a_reg
select -set fanout w:a_reg %co*
select -assert-min 1 o:* @fanout %i
delete -port o:* @fanout %d
opt_clean

[match *]
gold-nomatch a_reg
gold-nomatch read_addr
gold-nomatch phase_reg
gold-nomatch stepping
gold-nomatch reading
gold-nomatch busy
gold-nomatch phase_*

[strategy sat]
use sat
depth 2

[strategy pdr]
use sby
engine abc pdr
xprop off
