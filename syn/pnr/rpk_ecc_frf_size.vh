// the field register file at 8 registers, for its layout as one block; the
// full 32 registers are past what one layout takes. The register index
// narrows with it, so that every index names a register.
`include "rpk_defs.vh"
`undef RPK_FRF_REGS
`define RPK_FRF_REGS 8
`undef RPK_FRF_RW
`define RPK_FRF_RW 3
