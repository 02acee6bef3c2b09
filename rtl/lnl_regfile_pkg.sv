// Address groups of the register file and its configuration registers
package lnl_regfile_pkg;

  typedef enum logic [3:0] {
    AREA_NONE,
    AREA_RO,
    AREA_CTRL,
    AREA_CONFIG,
    AREA_STATIC_MASK,
    AREA_CHAIN_POLARITY,
    AREA_DESC,
    AREA_PROFILE_CTRL,
    AREA_PROFILE_DATA,
    AREA_STREAM,
    AREA_IRQ_ENABLE,
    AREA_IRQ_STATUS,
    AREA_TP
  } area_e;

endpackage
