`include "rpk_defs.vh"

module rpk_top_cov (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  exp_done,
    input logic                  ecc_done,
    input logic [ `RPK_OP_W-1:0] job_opcode,
    input logic                  rec_valid,
    input logic                  rec_ready,
    input logic [`RPK_ERR_W-1:0] rec_code,
    input logic                  abort_clear,
    input logic                  engine_abort,
    input logic                  m_axi_rvalid,
    input logic                  m_axi_rready,
    input logic [           1:0] m_axi_rresp,
    input logic                  m_axi_bvalid,
    input logic                  m_axi_bready,
    input logic [           1:0] m_axi_bresp,
    input logic                  m_axi_arvalid,
    input logic                  m_axi_arready,
    input logic                  m_axi_wvalid,
    input logic                  m_axi_wready,
    input logic                  s_axil_rvalid,
    input logic                  s_axil_rready,
    input logic                  s_entropy_valid,
    input logic                  s_entropy_ready,
    input logic [           3:0] irq,
    input logic                  alarm
);

  logic posted;
  assign posted = rec_valid && rec_ready;

  // each opcode runs to its sequencer's end
  c_done_rsa_public :
  cover property (@(posedge clk) disable iff (!rst_n) exp_done && job_opcode == `RPK_OP_RSA_PUBLIC);
  c_done_rsa_crt :
  cover property (@(posedge clk) disable iff (!rst_n) exp_done && job_opcode == `RPK_OP_RSA_CRT);
  c_done_dh_modexp :
  cover property (@(posedge clk) disable iff (!rst_n) exp_done && job_opcode == `RPK_OP_DH_MODEXP);
  c_done_ecdsa_sign :
  cover property (@(posedge clk) disable iff (!rst_n) ecc_done && job_opcode == `RPK_OP_ECDSA_SIGN);
  c_done_ecdsa_verify :
  cover property (@(posedge clk) disable iff (!rst_n) ecc_done && job_opcode == `RPK_OP_ECDSA_VERIFY);
  c_done_ecdh :
  cover property (@(posedge clk) disable iff (!rst_n) ecc_done && job_opcode == `RPK_OP_ECDH);
  c_done_x25519 :
  cover property (@(posedge clk) disable iff (!rst_n) ecc_done && job_opcode == `RPK_OP_X25519);

  // each completion code posted
  c_code_ok :
  cover property (@(posedge clk) disable iff (!rst_n) posted && rec_code == `RPK_ERR_OK);
  c_code_bad_opcode :
  cover property (@(posedge clk) disable iff (!rst_n) posted && rec_code == `RPK_ERR_BAD_OPCODE);
  c_code_bad_class :
  cover property (@(posedge clk) disable iff (!rst_n) posted && rec_code == `RPK_ERR_BAD_CLASS);
  c_code_bad_flags :
  cover property (@(posedge clk) disable iff (!rst_n) posted && rec_code == `RPK_ERR_BAD_FLAGS);
  c_code_bad_pointer :
  cover property (@(posedge clk) disable iff (!rst_n) posted && rec_code == `RPK_ERR_BAD_POINTER);
  c_code_desc_bus :
  cover property (@(posedge clk) disable iff (!rst_n) posted && rec_code == `RPK_ERR_DESC_BUS);
  c_code_read_bus :
  cover property (@(posedge clk) disable iff (!rst_n) posted && rec_code == `RPK_ERR_READ_BUS);
  c_code_write_bus :
  cover property (@(posedge clk) disable iff (!rst_n) posted && rec_code == `RPK_ERR_WRITE_BUS);
  c_code_bad_modulus :
  cover property (@(posedge clk) disable iff (!rst_n) posted && rec_code == `RPK_ERR_BAD_MODULUS);
  c_code_bad_operand :
  cover property (@(posedge clk) disable iff (!rst_n) posted && rec_code == `RPK_ERR_BAD_OPERAND);
  c_code_bad_exponent :
  cover property (@(posedge clk) disable iff (!rst_n) posted && rec_code == `RPK_ERR_BAD_EXPONENT);
  c_code_bad_point :
  cover property (@(posedge clk) disable iff (!rst_n) posted && rec_code == `RPK_ERR_BAD_POINT);
  c_code_bad_scalar :
  cover property (@(posedge clk) disable iff (!rst_n) posted && rec_code == `RPK_ERR_BAD_SCALAR);
  c_code_bad_signature :
  cover property (@(posedge clk) disable iff (!rst_n) posted && rec_code == `RPK_ERR_BAD_SIGNATURE);
  c_code_key_slot :
  cover property (@(posedge clk) disable iff (!rst_n) posted && rec_code == `RPK_ERR_KEY_SLOT);
  c_code_check :
  cover property (@(posedge clk) disable iff (!rst_n) posted && rec_code == `RPK_ERR_CHECK);
  c_code_entropy_stall :
  cover property (@(posedge clk) disable iff (!rst_n) posted && rec_code == `RPK_ERR_ENTROPY_STALL);
  c_code_entropy_fail :
  cover property (@(posedge clk) disable iff (!rst_n) posted && rec_code == `RPK_ERR_ENTROPY_FAIL);
  c_code_integrity :
  cover property (@(posedge clk) disable iff (!rst_n) posted && rec_code == `RPK_ERR_INTEGRITY);
  c_code_aborted :
  cover property (@(posedge clk) disable iff (!rst_n) posted && rec_code == `RPK_ERR_ABORTED);
  c_code_fault :
  cover property (@(posedge clk) disable iff (!rst_n) posted && rec_code == `RPK_ERR_FAULT);
  c_code_bad_nonce :
  cover property (@(posedge clk) disable iff (!rst_n) posted && rec_code == `RPK_ERR_BAD_NONCE);

  // aborts
  c_ring_abort :
  cover property (@(posedge clk) disable iff (!rst_n) abort_clear);
  c_engine_abort :
  cover property (@(posedge clk) disable iff (!rst_n) engine_abort);

  // bus errors on the master
  c_read_slverr :
  cover property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid && m_axi_rready && m_axi_rresp == 2'b10);
  c_read_decerr :
  cover property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid && m_axi_rready && m_axi_rresp == 2'b11);
  c_write_slverr :
  cover property (@(posedge clk) disable iff (!rst_n) m_axi_bvalid && m_axi_bready && m_axi_bresp == 2'b10);
  c_write_decerr :
  cover property (@(posedge clk) disable iff (!rst_n) m_axi_bvalid && m_axi_bready && m_axi_bresp == 2'b11);

  // backpressure on every stream
  c_read_address_stall :
  cover property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid && !m_axi_arready);
  c_write_data_stall :
  cover property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid && !m_axi_wready);
  c_register_read_stall :
  cover property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid && !s_axil_rready);
  c_entropy_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) s_entropy_valid && !s_entropy_ready);

  // interrupts and the alarm
  c_irq :
  cover property (@(posedge clk) disable iff (!rst_n) irq != 4'd0);
  c_alarm :
  cover property (@(posedge clk) disable iff (!rst_n) alarm);

endmodule

bind rpk_top rpk_top_cov u_top_cov (.*);
