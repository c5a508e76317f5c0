// fv_nal_chk: bound checker of the NAL packer fv_nal (handshakes of its external and internal
// streams, slot ownership of the row records and releases, memory-port burst rules, slice-done
// records, the write pointer's advance per published slice, no slice published after a write
// of it that was not written, no ring-space wait or burst under its frame's abort). Rules on
// inputs check the neighbor unit; rules on outputs and internal streams check fv_nal.
module fv_nal_chk #(
  parameter int NUM_CH = 8,    // channels
  parameter int CH_W   = 3,    // channel index width
  parameter int SLOT_W = 4,    // staging slot index width
  parameter int ROW_W  = 8,    // FV_ROWR_W
  parameter int ROW_CH = 0,    // FV_ROWR_CH_LSB
  parameter int ROW_ST = 0,    // FV_ROWR_STG_LSB
  parameter int MRQ_W  = 8,    // FV_MRQ_W
  parameter int ADDR_W = 40,   // byte address width (FV_MRQ_ADDR at bit 0)
  parameter int DATA_W = 128,  // memory-port data width
  parameter int SDN_W  = 8,    // FV_SDN_W
  parameter int PTR_W  = 28,   // ring offset width (FV_SDN_WPTR after CH and TAG)
  parameter int TAG_W  = 2,    // frame tag width
  parameter int TAG_N  = 4     // frame tags
) (
  input logic                    clk,
  input logic                    rst_n,
  // Row records, register copies
  input logic                    vlc_nal_row_valid,
  input logic                    vlc_nal_row_ready,
  input logic [       ROW_W-1:0] vlc_nal_row_data,
  input logic [NUM_CH*PTR_W-1:0] sch_reg_bs_size,
  input logic [      NUM_CH-1:0] sch_reg_bs_size_wr,
  // Slot release, slice done, stall
  input logic                    nal_sch_free_valid,
  input logic [        CH_W-1:0] nal_sch_free_ch,
  input logic [      SLOT_W-1:0] nal_sch_free_slot,
  input logic                    nal_sch_sdn_valid,
  input logic                    nal_sch_sdn_ready,
  input logic [       SDN_W-1:0] nal_sch_sdn_data,
  input logic                    nal_sch_stall_valid,
  // Client STGR
  input logic                    stgr_mem_ar_valid,
  input logic                    stgr_mem_ar_ready,
  input logic [       MRQ_W-1:0] stgr_mem_ar_data,
  input logic                    mem_stgr_r_valid,
  input logic                    mem_stgr_r_ready,
  // Client BSW
  input logic                    bsw_mem_aw_valid,
  input logic                    bsw_mem_aw_ready,
  input logic [       MRQ_W-1:0] bsw_mem_aw_data,
  input logic                    bsw_mem_w_valid,
  input logic                    bsw_mem_w_ready,
  input logic [      DATA_W-1:0] bsw_mem_w_data,
  input logic [    DATA_W/8-1:0] bsw_mem_w_strb,
  input logic                    bsw_mem_w_last,
  input logic                    mem_bsw_b_valid,
  input logic [             1:0] mem_bsw_b_resp,
  // Slice-table record owner of BSW, frame aborts, the slice's tag, ring writer and stall
  // sources
  input logic                    st_own,
  input logic [       TAG_N-1:0] sch_abort,
  input logic [       TAG_W-1:0] sl_tag,
  input logic                    ring_wait,
  input logic                    ring_issue,
  input logic                    ring_discard,
  input logic                    seq_stall_valid,
  input logic                    ring_stall_valid,
  // Internal streams: jobs, header requests, pairs, bytes, ring slice start
  input logic                    jb_valid,
  input logic                    jb_ready,
  input logic                    jb_end,
  input logic [            22:0] jb_nbits,
  input logic                    hdr_rq_valid,
  input logic                    hdr_rq_ready,
  input logic [             1:0] hdr_rq_kind,
  input logic                    ph_hdr,
  input logic                    hdr_out_valid,
  input logic                    hdr_out_ready,
  input logic [            31:0] hdr_out_code,
  input logic [             5:0] hdr_out_len,
  input logic                    jp_valid,
  input logic                    jp_ready,
  input logic [      DATA_W-1:0] jp_code,
  input logic [             7:0] jp_len,
  input logic                    jp_align,
  input logic                    jp_last,
  input logic                    bpk_out_valid,
  input logic                    bpk_out_ready,
  input logic [      DATA_W-1:0] bpk_out_data,
  input logic [             4:0] bpk_out_nb,
  input logic                    bpk_out_last,
  input logic                    ep_out_valid,
  input logic                    ep_out_ready,
  input logic [      DATA_W-1:0] ep_out_data,
  input logic [    DATA_W/8-1:0] ep_out_strb,
  input logic [             4:0] ep_out_nb,
  input logic                    ring_st_valid,
  input logic                    ring_st_ready,
  input logic [        CH_W-1:0] ring_st_ch,
  // Bytes of the ring slice in progress (slice-table LEN)
  input logic [            31:0] sl_len
);

  localparam int BEAT_B = DATA_W / 8;
  localparam int LEN_LSB = ADDR_W;  // FV_MRQ_LEN after ADDR
  localparam logic [31:0] BEAT_U = BEAT_B;
  localparam int unsigned NSL = NUM_CH << SLOT_W;  // slots of all channels

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Slots held by the packer: a record arrived and the slot is not released yet
  logic [(NUM_CH << SLOT_W)-1:0] held;
  wire [CH_W+SLOT_W-1:0] row_a = {vlc_nal_row_data[ROW_CH+:CH_W], vlc_nal_row_data[ROW_ST+:SLOT_W]};
  wire [CH_W+SLOT_W-1:0] free_a = {nal_sch_free_ch, nal_sch_free_slot};
  wire row_in = vlc_nal_row_valid && vlc_nal_row_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      for (int unsigned i = 0; i < NSL; i++) begin
        if (row_in && (row_a == (CH_W + SLOT_W)'(i))) held[i] <= 1'b1;
        else if (nal_sch_free_valid && (free_a == (CH_W + SLOT_W)'(i))) held[i] <= 1'b0;
      end
    end
  end

  // Transfer counters (wide enough for any test)
  logic [31:0] n_rbeat_req;  // STGR beats requested
  logic [31:0] n_rbeat;  // STGR beats taken
  logic [31:0] n_aw;  // BSW requests taken
  logic [31:0] n_wl;  // BSW bursts whose last beat is taken
  logic [31:0] n_b;  // BSW responses
  logic [5:0] w_beat;  // beat index in the current BSW burst
  logic [4:0] aw_len_q[$];  // lengths of BSW requests not yet written

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      n_rbeat_req <= '0;
      n_rbeat     <= '0;
      n_aw        <= '0;
      n_wl        <= '0;
      n_b         <= '0;
      w_beat      <= '0;
      aw_len_q.delete();
    end else begin
      if (stgr_mem_ar_valid && stgr_mem_ar_ready) begin
        n_rbeat_req <= n_rbeat_req + 32'(stgr_mem_ar_data[LEN_LSB+:5]) + 32'd1;
      end
      n_rbeat <= n_rbeat + 32'(mem_stgr_r_valid && mem_stgr_r_ready);
      if (bsw_mem_aw_valid && bsw_mem_aw_ready) begin
        aw_len_q.push_back(bsw_mem_aw_data[LEN_LSB+:5]);
        n_aw <= n_aw + 32'd1;
      end
      if (bsw_mem_w_valid && bsw_mem_w_ready) begin
        if (bsw_mem_w_last) begin
          w_beat <= '0;
          n_wl   <= n_wl + 32'd1;
          if (aw_len_q.size() > 0) void'(aw_len_q.pop_front());
        end else begin
          w_beat <= w_beat + 6'd1;
        end
      end
      n_b <= n_b + 32'(mem_bsw_b_valid);
    end
  end

  // No X on control signals once out of reset
  a_known :
  assert property (!$isunknown(
    {
      vlc_nal_row_valid,
      vlc_nal_row_ready,
      nal_sch_free_valid,
      nal_sch_sdn_valid,
      nal_sch_sdn_ready,
      nal_sch_stall_valid,
      stgr_mem_ar_valid,
      stgr_mem_ar_ready,
      mem_stgr_r_valid,
      mem_stgr_r_ready,
      bsw_mem_aw_valid,
      bsw_mem_aw_ready,
      bsw_mem_w_valid,
      bsw_mem_w_ready,
      mem_bsw_b_valid,
      jb_valid,
      jb_ready,
      hdr_rq_valid,
      hdr_rq_ready,
      ph_hdr,
      hdr_out_valid,
      jp_valid,
      bpk_out_valid,
      ep_out_valid,
      ring_st_valid,
      ring_st_ready
    }
  ));

  // Streams: once valid, valid and payload hold until the transfer
  a_sdn_hold :
  assert property (nal_sch_sdn_valid && !nal_sch_sdn_ready |=> nal_sch_sdn_valid && $stable(
    nal_sch_sdn_data
  ));
  a_ar_hold :
  assert property (stgr_mem_ar_valid && !stgr_mem_ar_ready |=> stgr_mem_ar_valid && $stable(
    stgr_mem_ar_data
  ));
  a_aw_hold :
  assert property (bsw_mem_aw_valid && !bsw_mem_aw_ready |=> bsw_mem_aw_valid && $stable(
    bsw_mem_aw_data
  ));
  a_w_hold :
  assert property (bsw_mem_w_valid && !bsw_mem_w_ready |=> bsw_mem_w_valid && $stable(
    {bsw_mem_w_data, bsw_mem_w_strb, bsw_mem_w_last}
  ));
  a_jb_hold :
  assert property (jb_valid && !jb_ready |=> jb_valid && $stable({jb_end, jb_nbits}));
  a_hrq_hold :
  assert property (hdr_rq_valid && !hdr_rq_ready |=> hdr_rq_valid && $stable(hdr_rq_kind));
  a_hout_hold :
  assert property (hdr_out_valid && !hdr_out_ready |=> hdr_out_valid && $stable(
    {hdr_out_code, hdr_out_len}
  ));
  a_jp_hold :
  assert property (jp_valid && !jp_ready |=> jp_valid && $stable(
    {jp_code, jp_len, jp_align, jp_last}
  ));
  a_bpk_hold :
  assert property (bpk_out_valid && !bpk_out_ready |=> bpk_out_valid && $stable(
    {bpk_out_data, bpk_out_nb, bpk_out_last}
  ));
  a_ep_hold :
  assert property (ep_out_valid && !ep_out_ready |=> ep_out_valid && $stable(
    {ep_out_data, ep_out_strb, ep_out_nb}
  ));

  // Beats: a NAL unit beat holds 1 to DATA_W / 8 bytes and is full unless it ends its NAL
  // unit; a ring beat's strobes are contiguous and count its bytes (at least one)
  a_bpk_nb :
  assert property (bpk_out_valid |-> (bpk_out_nb != 5'd0) && (32'(bpk_out_nb) <= BEAT_U) &&
                   (bpk_out_last || (32'(bpk_out_nb) == BEAT_U)));
  a_ep_strb :
  assert property (ep_out_valid |-> (ep_out_nb != 5'd0) && ($countones(
    ep_out_strb
  ) == 32'(ep_out_nb)) && ($countones(
    ep_out_strb ^ (ep_out_strb >> 1)
  ) <= 2));
  a_rst_hold :
  assert property (ring_st_valid && !ring_st_ready |=> ring_st_valid && $stable(ring_st_ch));

  // Row records are always taken, each for a slot the packer does not hold; releases only of
  // held slots
  a_row_ready :
  assert property (vlc_nal_row_ready);
  a_row_slot :
  assert property (row_in |-> !held[row_a]);
  a_free_held :
  assert property (nal_sch_free_valid |-> held[free_a]);

  // Fields: joiner fields at most a beat, header pairs at most 32 bits; the pair source leaves
  // fv_nal_hdr only when it holds no pair
  a_jp_len :
  assert property (jp_valid |-> 32'(jp_len) <= DATA_W);
  a_hout_len :
  assert property (hdr_out_valid |-> (hdr_out_len != 6'd0) && (hdr_out_len <= 6'd32));
  a_ph_clear :
  assert property ($fell(ph_hdr) |-> !hdr_out_valid);

  // Memory port: reads return no more beats than requested; write beats follow their request,
  // w_last on the request's final beat, responses never ahead of bursts; no burst crosses a
  // 4 KB boundary, no BSW burst a 256-byte boundary; strobes never all low
  a_r_count :
  assert property (mem_stgr_r_valid && mem_stgr_r_ready |-> n_rbeat < n_rbeat_req);
  a_ar_4k :
  assert property (stgr_mem_ar_valid |-> (13'(stgr_mem_ar_data[11:0]) +
                                          13'((32'(stgr_mem_ar_data[LEN_LSB+:5]) + 32'd1) * BEAT_U))
                   <= 13'd4096);
  a_aw_256 :
  assert property (bsw_mem_aw_valid |-> (9'(bsw_mem_aw_data[7:0]) +
                                         9'((32'(bsw_mem_aw_data[LEN_LSB+:5]) + 32'd1) * BEAT_U))
                   <= 9'd256);
  a_w_after_aw :
  assert property (bsw_mem_w_valid |-> n_aw > n_wl);
  a_w_last :
  assert property (bsw_mem_w_valid && (aw_len_q.size() > 0) |->
                   bsw_mem_w_last == (w_beat == 6'(aw_len_q[0])));
  a_w_strb :
  assert property (bsw_mem_w_valid |-> bsw_mem_w_strb != '0);
  a_b_count :
  assert property (mem_bsw_b_valid |-> n_b < n_wl);

  // Slice done: WPTR inside the channel's ring
  wire  [ CH_W-1:0] sdn_ch = nal_sch_sdn_data[CH_W-1:0];
  wire  [PTR_W-1:0] sdn_wptr = nal_sch_sdn_data[CH_W+TAG_W+:PTR_W];
  logic [PTR_W-1:0] size_v                                         [NUM_CH];
  always_comb begin
    for (int c = 0; c < NUM_CH; c++) size_v[c] = sch_reg_bs_size[c*PTR_W+:PTR_W];
  end
  a_sdn_wptr :
  assert property (nal_sch_sdn_valid |-> sdn_wptr < size_v[sdn_ch]);

  // Published slice (ABT = 0): WPTR moves past the WPTR of the channel's previous published
  // slice (0 after a CH_BS_SIZE write) by exactly the slice's bytes modulo the ring size, and a
  // slice has 1 to S - 1 bytes; a dropped slice leaves the pointer where it was. sched sums
  // these advances as the frame's BYTE_COUNT (doc/sched.rst, retirement).
  logic [PTR_W-1:0] pub_wptr[NUM_CH];  // WPTR of the channel's last published slice
  wire sdn_pub = nal_sch_sdn_valid && nal_sch_sdn_ready && !nal_sch_sdn_data[SDN_W-1];
  longint unsigned sdn_s;  // ring size of the slice's channel
  longint unsigned sdn_adv;  // (WPTR - previous WPTR) mod S
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_CH; c++) pub_wptr[c] <= '0;
    end else begin
      for (int c = 0; c < NUM_CH; c++) begin
        if (sch_reg_bs_size_wr[c]) pub_wptr[c] <= '0;
        else if (sdn_pub && (sdn_ch == CH_W'(c))) pub_wptr[c] <= sdn_wptr;
      end
    end
  end
  always_comb begin
    sdn_s   = 64'(size_v[sdn_ch]);
    sdn_adv = 0;
    if (sdn_s != 0) sdn_adv = (64'(sdn_wptr) + sdn_s - 64'(pub_wptr[sdn_ch])) % sdn_s;
  end
  a_sdn_adv :
  assert property (sdn_pub |-> (sdn_s != 0) && (64'(sl_len) == sdn_adv) && (sl_len != 32'd0) &&
                   (64'(sl_len) < sdn_s));

  // A slice is published only if every ring write response and its slice-table record's
  // response since its start were OKAY (FV_MRSP_DROP means the write was not done)
  logic ring_bad;  // a ring write response of the current slice was not OKAY
  logic rec_bad;  // the record write response of the current slice was not OKAY
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_bad <= 1'b0;
      rec_bad  <= 1'b0;
    end else begin
      if (ring_st_valid && ring_st_ready) ring_bad <= 1'b0;
      else if (mem_bsw_b_valid && !st_own && (mem_bsw_b_resp != 2'd0)) ring_bad <= 1'b1;
      if (ring_st_valid && ring_st_ready) rec_bad <= 1'b0;
      else if (mem_bsw_b_valid && st_own && (mem_bsw_b_resp != 2'd0)) rec_bad <= 1'b1;
    end
  end
  a_pub_ring_ok :
  assert property (sdn_pub |-> !ring_bad);
  a_pub_rec_ok :
  assert property (sdn_pub |-> !rec_bad);
  // An aborted frame's slice never waits for ring space and issues no ring burst: the wait
  // ends in the cycle sch_abort of its tag is seen
  a_wait_abort :
  assert property (ring_wait |-> !sch_abort[sl_tag]);
  a_issue_abort :
  assert property (ring_issue |-> !sch_abort[sl_tag]);
  // The two stall sources (admission, ring writer) never report in the same cycle
  a_stall_one :
  assert property (!(seq_stall_valid && ring_stall_valid));

  // Cover: ring stall, back-pressure on the outputs and the read data, dropped slices
  c_stall :
  cover property (nal_sch_stall_valid);
  c_sdn_stall :
  cover property (nal_sch_sdn_valid && !nal_sch_sdn_ready);
  c_r_hold :
  cover property (mem_stgr_r_valid && !mem_stgr_r_ready);
  c_aw_stall :
  cover property (bsw_mem_aw_valid && !bsw_mem_aw_ready);
  c_sdn_abt :
  cover property (nal_sch_sdn_valid && nal_sch_sdn_data[SDN_W-1]);
  c_align :
  cover property (jp_valid && jp_ready && jp_align && !jp_last);
  // Cover: a dropped slice's bank discarded, a ring-writer stall, a record not written
  c_discard :
  cover property (ring_discard);
  c_ring_stall :
  cover property (ring_stall_valid);
  c_rec_bad :
  cover property (mem_bsw_b_valid && st_own && (mem_bsw_b_resp != 2'd0));

endmodule
