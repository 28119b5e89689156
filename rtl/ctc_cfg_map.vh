// ===========================================================================
// ctc_cfg_map.vh : configuration vector sizes for port lists
// ===========================================================================
`ifndef CTC_CFG_MAP_VH
`define CTC_CFG_MAP_VH

// Must match CFG_W and N_REGS of ctc_cfg_fields.vh
`define CTC_CFG_W(nb)     (227 + 186 * (nb))
`define CTC_CFG_REGS(nb)  (38 + 17 * (nb))

`endif
