[gold]
read_verilog -lib -I gold/rtl gold/rtl/rpk_keystore_field.v gold/rtl/rpk_keystore_mem.v
read_verilog -I gold/rtl gold/rtl/rpk_keystore.v
prep -top rpk_keystore

[gate]
read_verilog -lib -I gate/rtl gate/rtl/rpk_keystore_field.v gate/rtl/rpk_keystore_mem.v
read_verilog -I gate/rtl gate/rtl/rpk_keystore.v
prep -top rpk_keystore

[strategy sat]
use sat
depth 1
