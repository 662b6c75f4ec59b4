// The top-level harness links the key store peek of dv/checkers, which reads
// RTL names that the netlist no longer has. This stands in for it so that the
// harness builds, and a test that needs the peek fails on the missing scope.
module rpk_gate_peek;

  export "DPI-C" function rpk_keystore_peek_word;
  export "DPI-C" function rpk_keystore_peek_bank;

  function automatic longint unsigned rpk_keystore_peek_word(input int slot, input int word);
    $fatal(1, "no key store peek in the netlist (slot %0d, word %0d)", slot, word);
    return 0;
  endfunction

  function automatic int rpk_keystore_peek_bank(input int slot);
    $fatal(1, "no key store peek in the netlist (slot %0d)", slot);
    return 0;
  endfunction

endmodule

bind rpk_top rpk_gate_peek u_gate_peek ();
