// fv_venc_top_cfg: the shipped configuration under test, as the register description and the
// descriptor checks see it: the CFG0 to CFG4 field values, the channel count and the
// configuration-dependent legal ranges. new() fills it from the configuration's CFG_*
// constants (rtl/include/fv_cfg_<config>.vh, chosen by the runner's define FV_CFG_SENSOR or
// FV_CFG_MULTICAM). check_spec() compares the figures that the requirements and
// doc/integration.rst (configurations) state for the configuration, typed in here, with those
// constants (doc/architecture.rst for the four frames in flight), and the lowest legal
// CH_STREAM.LEVEL_IDC of doc/registers.rst (PSLVERR, rule 4: 21 in multi-camera, 11 in
// sensor-node) with FV_BELT_LEVEL_MIN; every difference is a message (a test failure).
class fv_venc_top_cfg;

`ifdef FV_CFG_SENSOR
  `include "fv_cfg_sensor.vh"
`else
  `include "fv_cfg_multicam.vh"
`endif
  `include "fv_belt.vh"

  string       name;
  int unsigned num_ch;
  int unsigned frames_in_flight;
  int unsigned rows_in_turn;
  int unsigned group_rows;
  int unsigned max_width;
  int unsigned max_height;
  int unsigned group_skew;
  int unsigned p_sr_x;
  int unsigned p_sr_y;
  int unsigned b_sr_x;
  int unsigned b_sr_y;
  int unsigned ime_cand;
  int unsigned rfc_banks;
  int unsigned axi_data_w;
  int unsigned axi_addr_w;
  int unsigned max_rd_out;
  int unsigned max_wr_out;
  int unsigned belt_bytes;
  int unsigned fme_en;
  // Lowest legal CH_STREAM.LEVEL_IDC (doc/registers.rst, PSLVERR); the highest is 52
  int unsigned level_min;

  function new();
`ifdef FV_CFG_SENSOR
    name      = "sensor";
    level_min = 11;
`else
    name      = "multicam";
    level_min = 21;
`endif
    num_ch           = CFG_NUM_CH;
    frames_in_flight = CFG_FRAMES_IN_FLIGHT;
    rows_in_turn     = CFG_ROWS_IN_TURN;
    group_rows       = CFG_GROUP_ROWS;
    max_width        = CFG_MAX_WIDTH;
    max_height       = CFG_MAX_HEIGHT;
    group_skew       = CFG_GROUP_SKEW;
    p_sr_x           = CFG_P_SR_X;
    p_sr_y           = CFG_P_SR_Y;
    b_sr_x           = CFG_B_SR_X;
    b_sr_y           = CFG_B_SR_Y;
    ime_cand         = CFG_IME_CAND;
    rfc_banks        = CFG_RFC_BANKS;
    axi_data_w       = CFG_AXI_DATA_W;
    axi_addr_w       = CFG_AXI_ADDR_W;
    max_rd_out       = CFG_MAX_RD_OUT;
    max_wr_out       = CFG_MAX_WR_OUT;
    belt_bytes       = CFG_BELT_BYTES;
    fme_en           = CFG_FME_EN;
  endfunction

  // Value of a configuration constant named in the register description (column reset,
  // "cfg:<name>"); found = 0 for a name this class does not know.
  function int unsigned value(string cfg_name, output bit found);
    found = 1'b1;
    case (cfg_name)
      "CFG_NUM_CH":           return num_ch;
      "CFG_FRAMES_IN_FLIGHT": return frames_in_flight;
      "CFG_ROWS_IN_TURN":     return rows_in_turn;
      "CFG_GROUP_ROWS":       return group_rows;
      "CFG_MAX_WIDTH":        return max_width;
      "CFG_MAX_HEIGHT":       return max_height;
      "CFG_GROUP_SKEW":       return group_skew;
      "CFG_P_SR_X":           return p_sr_x;
      "CFG_P_SR_Y":           return p_sr_y;
      "CFG_B_SR_X":           return b_sr_x;
      "CFG_B_SR_Y":           return b_sr_y;
      "CFG_IME_CAND":         return ime_cand;
      "CFG_RFC_BANKS":        return rfc_banks;
      "CFG_AXI_DATA_W":       return axi_data_w;
      "CFG_AXI_ADDR_W":       return axi_addr_w;
      "CFG_MAX_RD_OUT":       return max_rd_out;
      "CFG_MAX_WR_OUT":       return max_wr_out;
      "CFG_BELT_BYTES":       return belt_bytes;
      "CFG_FME_EN":           return fme_en;
      default: begin
        found = 1'b0;
        return 0;
      end
    endcase
  endfunction

  local function void expect_eq(ref string msgs[$], input string what, int unsigned got,
                                int unsigned spec);
    if (got != spec)
      msgs.push_back(
        $sformatf("configuration %s: %s is %0d, the specification states %0d", name, what, got, spec
        ));
  endfunction

  // The configuration's figures against the specification (requirements, configurations;
  // doc/integration.rst, configurations; doc/registers.rst, PSLVERR rule 4).
  function void check_spec(ref string msgs[$]);
`ifdef FV_CFG_SENSOR
    expect_eq(msgs, "CFG_NUM_CH", num_ch, 2);
    expect_eq(msgs, "CFG_MAX_WIDTH", max_width, 352);
    expect_eq(msgs, "CFG_P_SR_X", p_sr_x, 16);
    expect_eq(msgs, "CFG_P_SR_Y", p_sr_y, 8);
    expect_eq(msgs, "CFG_B_SR_X", b_sr_x, 8);
    expect_eq(msgs, "CFG_B_SR_Y", b_sr_y, 4);
    expect_eq(msgs, "CFG_IME_CAND", ime_cand, 4);
    expect_eq(msgs, "CFG_RFC_BANKS", rfc_banks, 4);
    expect_eq(msgs, "CFG_BELT_BYTES", belt_bytes, 8 * 1024);
    expect_eq(msgs, "CFG_ROWS_IN_TURN", rows_in_turn, 1);
    expect_eq(msgs, "CFG_AXI_DATA_W", axi_data_w, 64);
    expect_eq(msgs, "CFG_MAX_RD_OUT", max_rd_out, 4);
    expect_eq(msgs, "CFG_MAX_WR_OUT", max_wr_out, 4);
`else
    expect_eq(msgs, "CFG_NUM_CH", num_ch, 8);
    expect_eq(msgs, "CFG_MAX_WIDTH", max_width, 4096);
    expect_eq(msgs, "CFG_P_SR_X", p_sr_x, 128);
    expect_eq(msgs, "CFG_P_SR_Y", p_sr_y, 64);
    expect_eq(msgs, "CFG_B_SR_X", b_sr_x, 64);
    expect_eq(msgs, "CFG_B_SR_Y", b_sr_y, 32);
    expect_eq(msgs, "CFG_IME_CAND", ime_cand, 16);
    expect_eq(msgs, "CFG_RFC_BANKS", rfc_banks, 16);
    expect_eq(msgs, "CFG_BELT_BYTES", belt_bytes, 128 * 1024);
    expect_eq(msgs, "CFG_ROWS_IN_TURN", rows_in_turn, 0);
    expect_eq(msgs, "CFG_GROUP_SKEW", group_skew, 2);
    expect_eq(msgs, "CFG_AXI_DATA_W", axi_data_w, 128);
    expect_eq(msgs, "CFG_MAX_RD_OUT", max_rd_out, 32);
    expect_eq(msgs, "CFG_MAX_WR_OUT", max_wr_out, 16);
`endif
    expect_eq(msgs, "CFG_GROUP_ROWS", group_rows, 4);
    expect_eq(msgs, "CFG_FRAMES_IN_FLIGHT", frames_in_flight, 4);
    expect_eq(msgs, "CFG_AXI_ADDR_W", axi_addr_w, 40);
    expect_eq(msgs, "FV_BELT_LEVEL_MIN", FV_BELT_LEVEL_MIN, level_min);
  endfunction

endclass
