[gold]
read_verilog -I gold/rtl gold/rtl/rpk_fifo.v gold/rtl/rpk_entropy.v
prep -top rpk_entropy
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -zinit -w rpk_entropy
select -assert-count 1 rpk_entropy/c:u_fifo
expose -evert rpk_entropy/c:u_fifo
hierarchy -top rpk_entropy
select -assert-none rpk_entropy/c:u_fifo
memory_map
opt_clean
select -assert-count 1 w:timer_reg
select -set fanout w:timer_reg %co*
select -assert-min 1 o:* @fanout %i
delete -port o:* @fanout %d
opt_clean

[gate]
read_verilog -I gate/rtl gate/rtl/rpk_fifo.v gate/rtl/rpk_entropy.v
prep -top rpk_entropy
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -zinit -w rpk_entropy
select -assert-count 1 rpk_entropy/c:u_fifo
expose -evert rpk_entropy/c:u_fifo
hierarchy -top rpk_entropy
select -assert-none rpk_entropy/c:u_fifo
memory_map
opt_clean
select -assert-count 1 w:timer_reg
select -set fanout w:timer_reg %co*
select -assert-min 1 o:* @fanout %i
delete -port o:* @fanout %d
opt_clean

[match *]
gold-nomatch timer_reg
gold-nomatch reserved_reg

[partition *]
merge /^(reserved|stall|words_ready|take|discard|flush|need_reg|pop_data|u_fifo\.flush|u_fifo\.m_ready)$/

[strategy sat]
use sat
depth 2

[strategy scorr]
use sby
engine abc scorr; pdr
xprop off
