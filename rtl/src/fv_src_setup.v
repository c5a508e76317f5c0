// fv_src_setup: per-MB address set-up of the source fetch (doc/src.rst, set-up).
// Function: from the MB position and the frame's source fields computes, for the luma plane
//   (0), the Cb or CbCr plane (1) and the Cr plane (2, I420 only), the byte address of the first
//   pixel of row 0, the byte offset in its first beat, the valid bytes per row, the beats per
//   row, the valid rows and the stride. One multiply or one add per step.
// Latency: start at edge t; job_valid rises after edge t + 5 and holds until job_take.
// Handshakes: start is accepted only while in_ready (registered state); job_valid/job_take.
module fv_src_setup #(
  parameter integer ADDR_W  = 40,  // byte address
  parameter integer BEAT_B  = 16,  // bytes per memory beat (8 or 16)
  parameter integer MBX_W   = 8,   // MB column
  parameter integer MBY_W   = 8,   // MB row
  parameter integer CROPW_W = 13,  // crop width
  parameter integer CROPH_W = 12,  // crop height
  parameter integer STR_W   = 16   // strides and crop origin
) (
  // Clock and reset
  input  wire                clk,        // core clock
  input  wire                rst_n,      // core reset, active low, asynchronous
  // MB start
  input  wire                start,      // MB accepted (only while in_ready)
  output wire                in_ready,   // set-up free
  input  wire [   MBX_W-1:0] mbx,        // MB column
  input  wire [   MBY_W-1:0] mby,        // MB row
  input  wire [   STR_W-1:0] crop_x,     // crop origin x, pixels (even)
  input  wire [   STR_W-1:0] crop_y,     // crop origin y, pixels (even)
  input  wire [ CROPW_W-1:0] crop_w,     // crop width, pixels (even)
  input  wire [ CROPH_W-1:0] crop_h,     // crop height, pixels (even)
  input  wire [   STR_W-1:0] str_y,      // luma stride, bytes
  input  wire [   STR_W-1:0] str_c,      // chroma stride, bytes
  input  wire [  ADDR_W-1:0] base_y,     // luma plane base
  input  wire [  ADDR_W-1:0] base_u,     // CbCr (NV12) or Cb (I420) plane base
  input  wire [  ADDR_W-1:0] base_v,     // Cr plane base (I420)
  input  wire                i420,       // 1: I420, 0: NV12
  // Job (planes p = 0, 1, 2 at [p * W +: W])
  output wire                job_valid,  // set-up result held
  input  wire                job_take,   // request engine takes it
  output wire                job_i420,   // three planes
  output wire [3*ADDR_W-1:0] job_addr,   // byte address of row 0's first valid pixel
  output wire [     3*4-1:0] job_off,    // byte offset of that pixel in its beat
  output wire [     3*5-1:0] job_nb,     // valid bytes per row (1..16)
  output wire [     3*2-1:0] job_cnt,    // beats per row (1..3)
  output wire [     3*5-1:0] job_rows,   // valid rows (1..16)
  output wire [ 3*STR_W-1:0] job_str     // stride
);

  localparam integer LB = (BEAT_B == 16) ? 4 : 3;  // log2 of the beat size
  localparam integer PW = 2 * STR_W;  // product width

  // Elaboration-time parameter checks
  generate
    if ((BEAT_B != 8) && (BEAT_B != 16)) begin : g_bad_beat
      $error("fv_src_setup: BEAT_B must be 8 or 16");
      fv_src_illegal_parameter u_stop ();
    end
  endgenerate

  // ---------------------------------------------------------------- step control
  reg  [4:0] su_vld;  // step k holds a result (k = 1..5 at bit k-1)
  reg        su_job;  // result waits for the engine
  wire       su_busy = (|su_vld) || su_job;

  assign in_ready  = !su_busy;
  assign job_valid = su_job;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      su_vld <= 5'd0;
      su_job <= 1'b0;
    end else begin
      su_vld <= {su_vld[3:0], start && in_ready};
      if (su_vld[4]) su_job <= 1'b1;
      else if (job_take) su_job <= 1'b0;
    end
  end

  // ---------------------------------------------------------------- step 1: positions, sizes
  wire [  STR_W-1:0] su_mbx16 = {{(STR_W - MBX_W - 4) {1'b0}}, mbx, 4'd0};
  wire [  STR_W-1:0] su_mby16 = {{(STR_W - MBY_W - 4) {1'b0}}, mby, 4'd0};
  wire [  STR_W-1:0] su_mbx8 = {{(STR_W - MBX_W - 3) {1'b0}}, mbx, 3'd0};
  wire [  STR_W-1:0] su_mby8 = {{(STR_W - MBY_W - 3) {1'b0}}, mby, 3'd0};
  wire [CROPW_W-1:0] su_wrem = crop_w - su_mbx16[CROPW_W-1:0];  // columns left, >= 2
  wire [CROPH_W-1:0] su_hrem = crop_h - su_mby16[CROPH_W-1:0];  // rows left, >= 2

  reg  [  STR_W-1:0] su_lx_s1;  // luma column of the MB's first pixel
  reg  [  STR_W-1:0] su_ly_s1;  // luma row
  reg  [  STR_W-1:0] su_cx_s1;  // chroma column (I420 byte)
  reg  [  STR_W-1:0] su_cy_s1;  // chroma row
  reg  [        4:0] su_n_s1;  // valid luma columns (1..16)
  reg  [        4:0] su_ry_s1;  // valid luma rows (1..16)
  reg  [  STR_W-1:0] su_stry;  // strides, bases and format, held for the MB
  reg  [  STR_W-1:0] su_strc;
  reg  [ ADDR_W-1:0] su_basey;
  reg  [ ADDR_W-1:0] su_baseu;
  reg  [ ADDR_W-1:0] su_basev;
  reg                su_i420;

  always @(posedge clk) begin
    if (start && in_ready) begin
      su_lx_s1 <= crop_x + su_mbx16;
      su_ly_s1 <= crop_y + su_mby16;
      su_cx_s1 <= {1'b0, crop_x[STR_W-1:1]} + su_mbx8;
      su_cy_s1 <= {1'b0, crop_y[STR_W-1:1]} + su_mby8;
      su_n_s1  <= (su_wrem >= 16) ? 5'd16 : su_wrem[4:0];
      su_ry_s1 <= (su_hrem >= 16) ? 5'd16 : su_hrem[4:0];
      su_stry  <= str_y;
      su_strc  <= str_c;
      su_basey <= base_y;
      su_baseu <= base_u;
      su_basev <= base_v;
      su_i420  <= i420;
    end
  end

  // ---------------------------------------------------------------- step 2: row products
  reg [PW-1:0] su_py_s2;
  reg [PW-1:0] su_pc_s2;

  always @(posedge clk) begin
    if (su_vld[0]) begin
      su_py_s2 <= su_ly_s1 * su_stry;
      su_pc_s2 <= su_cy_s1 * su_strc;
    end
  end

  // ---------------------------------------------------------------- step 3: row plus column
  reg [PW-1:0] su_ty_s3;
  reg [PW-1:0] su_tc_s3;

  always @(posedge clk) begin
    if (su_vld[1]) begin
      su_ty_s3 <= su_py_s2 + {{STR_W{1'b0}}, su_lx_s1};
      su_tc_s3 <= su_pc_s2 + {{STR_W{1'b0}}, (su_i420 ? su_cx_s1 : su_lx_s1)};
    end
  end

  // ---------------------------------------------------------------- step 4: plane bases
  reg [ADDR_W-1:0] su_ay_s4;
  reg [ADDR_W-1:0] su_a0_s4;
  reg [ADDR_W-1:0] su_a1_s4;

  always @(posedge clk) begin
    if (su_vld[2]) begin
      su_ay_s4 <= su_basey + {{(ADDR_W - PW) {1'b0}}, su_ty_s3};
      su_a0_s4 <= su_baseu + {{(ADDR_W - PW) {1'b0}}, su_tc_s3};
      su_a1_s4 <= su_basev + {{(ADDR_W - PW) {1'b0}}, su_tc_s3};
    end
  end

  // ---------------------------------------------------------------- step 5: beats per row
  wire [4:0] su_nbc = su_i420 ? {1'b0, su_n_s1[4:1]} : su_n_s1;  // chroma valid bytes
  wire [3:0] su_offy = {{(4 - LB) {1'b0}}, su_ay_s4[LB-1:0]};
  wire [3:0] su_off0 = {{(4 - LB) {1'b0}}, su_a0_s4[LB-1:0]};
  wire [3:0] su_off1 = {{(4 - LB) {1'b0}}, su_a1_s4[LB-1:0]};
  wire [5:0] su_endy = {2'd0, su_offy} + {1'b0, su_n_s1} - 6'd1;  // last byte in the window
  wire [5:0] su_end0 = {2'd0, su_off0} + {1'b0, su_nbc} - 6'd1;
  wire [5:0] su_end1 = {2'd0, su_off1} + {1'b0, su_nbc} - 6'd1;
  wire [5:0] su_cnty = (su_endy >> LB) + 6'd1;
  wire [5:0] su_cnt0 = (su_end0 >> LB) + 6'd1;
  wire [5:0] su_cnt1 = (su_end1 >> LB) + 6'd1;

  reg [ADDR_W-1:0] su_addr_q[0:2];
  reg [3:0] su_off_q[0:2];
  reg [4:0] su_nb_q[0:2];
  reg [1:0] su_cnt_q[0:2];
  reg [4:0] su_rows_q[0:2];

  always @(posedge clk) begin
    if (su_vld[3]) begin
      su_addr_q[0] <= su_ay_s4;
      su_addr_q[1] <= su_a0_s4;
      su_addr_q[2] <= su_a1_s4;
      su_off_q[0]  <= su_offy;
      su_off_q[1]  <= su_off0;
      su_off_q[2]  <= su_off1;
      su_nb_q[0]   <= su_n_s1;
      su_nb_q[1]   <= su_nbc;
      su_nb_q[2]   <= su_nbc;
      su_cnt_q[0]  <= su_cnty[1:0];
      su_cnt_q[1]  <= su_cnt0[1:0];
      su_cnt_q[2]  <= su_cnt1[1:0];
      su_rows_q[0] <= su_ry_s1;
      su_rows_q[1] <= {1'b0, su_ry_s1[4:1]};
      su_rows_q[2] <= {1'b0, su_ry_s1[4:1]};
    end
  end

  // ---------------------------------------------------------------- job outputs
  assign job_i420 = su_i420;
  genvar p;
  generate
    for (p = 0; p < 3; p = p + 1) begin : g_plane
      assign job_addr[p*ADDR_W+:ADDR_W] = su_addr_q[p];
      assign job_off[p*4+:4]            = su_off_q[p];
      assign job_nb[p*5+:5]             = su_nb_q[p];
      assign job_cnt[p*2+:2]            = su_cnt_q[p];
      assign job_rows[p*5+:5]           = su_rows_q[p];
    end
  endgenerate
  assign job_str = {su_strc, su_strc, su_stry};

  wire su_unused = &{1'b0, su_cnty[5:2], su_cnt0[5:2], su_cnt1[5:2]};

endmodule
