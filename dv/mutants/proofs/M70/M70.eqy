[gold]
read_verilog -lib -I gold/rtl gold/rtl/rpk_ram_sp.v
read_verilog -I gold/rtl gold/rtl/rpk_secded_enc.v gold/rtl/rpk_secded_dec.v gold/rtl/rpk_keystore_mem.v
prep -flatten -top rpk_keystore_mem
select -assert-count 2 rpk_keystore_mem/c:*u_ram
expose -evert rpk_keystore_mem/c:*u_ram
hierarchy -top rpk_keystore_mem
select -assert-none rpk_keystore_mem/c:*u_ram
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -zinit -w rpk_keystore_mem
memory_map
opt_clean
select -assert-count 2 w:*.tail_reg
select -set fanout w:*.tail_reg %co*
select -assert-min 1 o:* @fanout %i
delete -port o:* @fanout %d
opt_clean

[gate]
read_verilog -lib -I gate/rtl gate/rtl/rpk_ram_sp.v
read_verilog -I gate/rtl gate/rtl/rpk_secded_enc.v gate/rtl/rpk_secded_dec.v gate/rtl/rpk_keystore_mem.v
prep -flatten -top rpk_keystore_mem
select -assert-count 2 rpk_keystore_mem/c:*u_ram
expose -evert rpk_keystore_mem/c:*u_ram
hierarchy -top rpk_keystore_mem
select -assert-none rpk_keystore_mem/c:*u_ram
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -zinit -w rpk_keystore_mem
memory_map
opt_clean
select -assert-count 2 w:*.tail_reg
select -set fanout w:*.tail_reg %co*
select -assert-min 1 o:* @fanout %i
delete -port o:* @fanout %d
opt_clean

[match *]
gold-nomatch /gen_ram\[[01]\]\.(?!u_ram\.|word_reg$|last_reg$|yield_reg$|tail_len_reg$|forced_reg$|erase_pend_reg$|flush_reg$).*/

[strategy sat]
use sat
depth 2

[strategy pdr]
use sby
engine abc pdr
xprop off
