# One row a unit: file list of rtl/, instance path in rpk_top (its keep list
# lines), core utilization in percent, aspect ratio, placement density, macros
# (ram: the operand RAM macro, mm: the multiplier's unit layouts, -: none),
# then further settings: dense_pins and pins_on_four_layers for a unit whose
# ports outnumber the pin positions of a die of its cells, or a setting of the
# flow as NAME=VALUE.
# A unit with many ports gets a low utilization, since its die is set by the
# positions its pins need. SLEW_MARGIN and CAP_MARGIN make the repairs before
# routing keep a share of the limits in hand for wires that routing makes
# longer. make pnr lays out the units
# of PNR_UNITS in this order; PNR_TOPS take other layouts as macros.

PNR_UNITS :=

#                              files     instance                           util aspect density macros
PNR_UNITS += rpk_mm_store
PNR_UNIT.rpk_mm_store     := rpk_mm.f  u_arith.u_mm0.g_store[0].u_store.    18      1    0.65 - dense_pins
PNR_UNITS += rpk_mm_lane
PNR_UNIT.rpk_mm_lane      := rpk_mm.f  u_arith.u_mm0.g_lane[0].u_xy.        50      1    0.65 -
PNR_UNITS += rpk_mm_accum
PNR_UNIT.rpk_mm_accum     := rpk_mm.f  u_arith.u_mm0.u_accum.               50      1    0.65 -
PNR_UNITS += rpk_mm_quot
PNR_UNIT.rpk_mm_quot      := rpk_mm.f  u_arith.u_mm0.u_quot.                50      1    0.65 -
PNR_UNITS += rpk_mm_fin
PNR_UNIT.rpk_mm_fin       := rpk_mm.f  u_arith.u_mm0.u_fin.                 33      1    0.65 - dense_pins
PNR_UNITS += rpk_regs
PNR_UNIT.rpk_regs         := rpk_top.f u_regs.                              50      1    0.65 -
PNR_UNITS += rpk_ring_sched
PNR_UNIT.rpk_ring_sched   := rpk_top.f u_sched.                             50      1    0.65 -
PNR_UNITS += rpk_desc
PNR_UNIT.rpk_desc         := rpk_top.f u_desc.                              50      1    0.65 -
PNR_UNITS += rpk_cpl
PNR_UNIT.rpk_cpl          := rpk_top.f u_cpl.                               50      1    0.65 -
PNR_UNITS += rpk_job_ctrl
PNR_UNIT.rpk_job_ctrl     := rpk_top.f u_job.                               50      1    0.65 -
PNR_UNITS += rpk_opmem
PNR_UNIT.rpk_opmem        := rpk_top.f u_opmem.                             40      1    0.60 ram
PNR_UNITS += rpk_keystore
PNR_UNIT.rpk_keystore     := rpk_top.f u_keystore.                          40      1    0.60 ram
PNR_UNITS += rpk_validator
PNR_UNIT.rpk_validator    := rpk_top.f u_validator.                         50      1    0.65 -
PNR_UNITS += rpk_modarith
PNR_UNIT.rpk_modarith     := rpk_top.f u_arith.u_modarith.                  50      1    0.65 -
PNR_UNITS += rpk_ecc_curves
PNR_UNIT.rpk_ecc_curves   := rpk_top.f u_ecc.u_curves.                      50      1    0.65 -
PNR_UNITS += rpk_fault_mon
PNR_UNIT.rpk_fault_mon    := rpk_top.f u_fault_mon.                         50      1    0.65 -
PNR_UNITS += rpk_entropy
PNR_UNIT.rpk_entropy      := rpk_top.f u_entropy.                           50      1    0.65 -
PNR_UNITS += rpk_cmd_mux
PNR_UNIT.rpk_cmd_mux      := rpk_top.f u_cmd_mux.                           10      1    0.65 -
# the DMA's two command multiplexers, one module with two widths
PNR_UNITS += rpk_dma_rd_mux
PNR_UNIT.rpk_dma_rd_mux   := rpk_top.f u_rd_mux.                            10      1    0.65 - dense_pins
PNR_MODULE.rpk_dma_rd_mux := rpk_dma_cmd_mux
PNR_PARAMS.rpk_dma_rd_mux := WIDTH=80
PNR_UNITS += rpk_dma_wr_mux
PNR_UNIT.rpk_dma_wr_mux   := rpk_top.f u_wr_mux.                            10      1    0.65 - dense_pins
PNR_MODULE.rpk_dma_wr_mux := rpk_dma_cmd_mux
PNR_PARAMS.rpk_dma_wr_mux := WIDTH=228
PNR_UNITS += rpk_mm_ctrl
PNR_UNIT.rpk_mm_ctrl      := rpk_mm.f  u_arith.u_mm0.u_ctrl.                50      1    0.65 -
PNR_UNITS += rpk_arith_route
PNR_UNIT.rpk_arith_route  := rpk_top.f u_arith.u_route0.                    50      1    0.65 -
PNR_UNITS += rpk_dma
PNR_UNIT.rpk_dma          := rpk_top.f u_dma.                               50      1    0.65 -
PNR_UNITS += rpk_expseq
PNR_UNIT.rpk_expseq       := rpk_top.f u_expseq.                            50      1    0.65 -
PNR_UNITS += rpk_eccseq
PNR_UNIT.rpk_eccseq       := rpk_top.f u_ecc.u_seq.                         50      1    0.65 -
PNR_UNITS += rpk_ecc_ucode
PNR_UNIT.rpk_ecc_ucode    := rpk_top.f u_ecc.u_ucode.                       50      1    0.65 -
# the field register file as one block, so that its file bus stays inside, at 8
# registers (syn/pnr/rpk_ecc_frf.f), since the full 32 are past 150,000 cells;
# its lanes, transfer, load and capture stages also at full size by their parts
PNR_UNITS += rpk_ecc_frf
PNR_UNIT.rpk_ecc_frf      := ../syn/pnr/rpk_ecc_frf.f u_ecc.u_frf.          50      1    0.65 -
PNR_UNITS += rpk_ecc_frf_lane
PNR_UNIT.rpk_ecc_frf_lane := rpk_top.f u_ecc.u_frf.g_lane[0].u_lane.       4.5      1    0.65 - dense_pins
PNR_UNITS += rpk_ecc_frf_xfer
PNR_UNIT.rpk_ecc_frf_xfer := rpk_top.f u_ecc.u_frf.u_xfer.                   3      1    0.65 - dense_pins pins_on_four_layers SLEW_MARGIN=20 CAP_MARGIN=20
PNR_UNITS += rpk_ecc_frf_load
PNR_UNIT.rpk_ecc_frf_load := rpk_top.f u_ecc.u_frf.u_load.                 1.8      1    0.65 - dense_pins
PNR_UNITS += rpk_ecc_frf_cap
PNR_UNIT.rpk_ecc_frf_cap  := rpk_top.f u_ecc.u_frf.g_cap[0].u_cap.          20      1    0.65 - dense_pins

# the multiplier with its units as macros, from the abstracts and timing
# models of the units' layouts
PNR_TOPS := rpk_mm
PNR_UNIT.rpk_mm           := rpk_mm.f  u_arith.u_mm0.                        50      1    0.60 mm
PNR_BLOCKS.rpk_mm         := rpk_mm_ctrl rpk_mm_store rpk_mm_lane rpk_mm_accum rpk_mm_quot rpk_mm_fin
