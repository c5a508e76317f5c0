// fv_vlc_pack_if: signals of fv_vlc_pack (128-bit memory port, 3-bit channel, 2-bit frame tag)
// for the bit-packer testbench classes.
interface fv_vlc_pack_if (
  input logic clk,
  input logic rst_n
);
  logic         pr_valid;
  logic         pr_ready;
  logic [ 31:0] pr_code;
  logic [  5:0] pr_len;
  logic [  3:0] pr_tag;
  logic         rb_valid;
  logic         rb_ready;
  logic [ 39:0] rb_base;
  logic [ 19:0] rb_size;
  logic [ 19:0] rb_bofs;
  logic [  2:0] rb_ch;
  logic [  1:0] rb_ftag;
  logic         re_valid;
  logic         re_ready;
  logic [  2:0] re_ch;
  logic [  1:0] re_ftag;
  logic [  7:0] re_mby;
  logic [  3:0] re_slot;
  logic [ 15:0] re_lead;
  logic [ 15:0] re_trail;
  logic [ 15:0] re_mbcnt;
  logic [  5:0] re_qp;
  logic [  5:0] re_endqp;
  logic         re_carrier;
  logic [  4:0] re_flg;
  logic [ 15:0] re_seq;
  logic         sz_valid;
  logic [ 11:0] sz_bits;
  logic [ 31:0] sz_arg;
  logic         ovf_valid;
  logic [  1:0] ovf_ftag;
  logic         mw_req_valid;
  logic         mw_req_ready;
  logic [ 39:0] mw_req_addr;
  logic [  2:0] mw_req_ch;
  logic [  1:0] mw_req_ftag;
  logic         mw_dat_valid;
  logic         mw_dat_ready;
  logic [127:0] mw_dat_data;
  logic [ 15:0] mw_dat_strb;
  logic         mw_rsp_valid;
  logic         rd_valid;
  logic         rd_ready;
  logic [  2:0] rd_ch;
  logic [  1:0] rd_ftag;
  logic [  7:0] rd_mby;
  logic [  3:0] rd_slot;
  logic [ 22:0] rd_nbits;
  logic [ 15:0] rd_lead;
  logic [ 15:0] rd_trail;
  logic         rd_qpdv;
  logic [ 22:0] rd_qpdp;
  logic [ 15:0] rd_pcmn;
  logic [  5:0] rd_qp;
  logic [  5:0] rd_endqp;
  logic [  4:0] rd_flg;
  logic         rd_ovf;
endinterface
