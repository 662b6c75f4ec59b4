[gold]
read_verilog -I gold/rtl gold/rtl/macros/fakeram7_2048x39.v gold/rtl/rpk_ram_sp.v gold/rtl/rpk_secded_enc.v gold/rtl/rpk_secded_dec.v gold/rtl/rpk_opm_fold.v gold/rtl/rpk_opmem.v
prep -top rpk_opmem
uniquify
hierarchy -top rpk_opmem
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -zinit -w rpk_opmem
blackbox *.u_ram
hierarchy -top rpk_opmem
expose -evert rpk_opmem/c:*u_ram
hierarchy -top rpk_opmem
flatten
memory_map
opt_clean
select -assert-count 1 w:scrub_addr_reg
select -set fanout w:scrub_addr_reg %co*
select -assert-min 1 o:* @fanout %i
delete -port o:* @fanout %d
opt_clean

[gate]
read_verilog -I gate/rtl gate/rtl/macros/fakeram7_2048x39.v gate/rtl/rpk_ram_sp.v gate/rtl/rpk_secded_enc.v gate/rtl/rpk_secded_dec.v gate/rtl/rpk_opm_fold.v gate/rtl/rpk_opmem.v
prep -top rpk_opmem
uniquify
hierarchy -top rpk_opmem
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -zinit -w rpk_opmem
blackbox *.u_ram
hierarchy -top rpk_opmem
expose -evert rpk_opmem/c:*u_ram
hierarchy -top rpk_opmem
flatten
memory_map
opt_clean
select -assert-count 1 w:scrub_addr_reg
select -set fanout w:scrub_addr_reg %co*
select -assert-min 1 o:* @fanout %i
delete -port o:* @fanout %d
opt_clean

[match *]
gold-nomatch scrub_addr_reg
gold-nomatch scrub_busy_reg
gold-nomatch scrub_go

[partition *]
merge /scrub_busy|scrub_done_reg|gen_bank.*addr/

[strategy sat]
use sat
depth 2

[strategy pdr]
use sby
engine abc pdr
xprop off
