// fv_mc_ut_crd: mode decision's chroma reads (doc/mc.rst, Chroma reads for mode decision):
// offers requests (LIST at bit 0, TAG, then CX and CY, signed) for P and B frames of the
// phase at random times and positions, inside and outside the picture; valid and data are
// held until md_mc_crd_ready. Checks every response: nine beats per request in request order,
// beat r holding Cb samples 0..8 of area row r at [71:0] and Cr at [143:72], each sample the
// picture's sample at (CX + i, CY + r) clamped into the coded picture.
class fv_mc_ut_crd;
  virtual fv_mc_if vif;
  fv_mc_ut_frame frames[$];  // P and B frames of the phase
  int n_left;  // requests still to offer in the phase
  int pct = 3;  // chance per cycle of a new offer
  bit on;
  // Requests taken, in order
  int q_pic[$];
  int q_cx[$];
  int q_cy[$];
  int beat;
  // Offer
  int o_pic;
  int o_cx;
  int o_cy;
  // Counts
  int n_req;
  int n_beat;
  int n_bad;

  function new(virtual fv_mc_if v);
    vif = v;
  endfunction

  function void start(fv_mc_ut_frame fr[$], int n);
    frames.delete();
    foreach (fr[i]) if (fr[i].ft != FT_I) frames.push_back(fr[i]);
    n_left = (frames.size() != 0) ? n : 0;
  endfunction

  function bit busy();
    return n_left != 0 || on || q_pic.size() != 0;
  endfunction

  task sample ();
    if (vif.crd_rvalid) begin
      logic [CRD_W-1:0] d = vif.crd_rdata;
      n_beat++;
      if (q_pic.size() == 0) begin
        fv_ut_report::error("md chroma read beat without a request");
      end else begin
        for (int c = 0; c < 2; c++) begin
          for (int i = 0; i < 9; i++) begin
            int e = mcut_csample(q_pic[0], c, q_cx[0] + i, q_cy[0] + beat);
            int g = int'(d[72*c+8*i+:8]);
            if (g != e) begin
              n_bad++;
              fv_ut_report::error($sformatf(
                                  "md chroma read (%0d, %0d) of picture %0d: %s %0d row %0d %s",
                                  q_cx[0],
                                  q_cy[0],
                                  q_pic[0],
                                  (c == 0) ? "Cb" : "Cr",
                                  i,
                                  beat,
                                  $sformatf(
                                    "got %0d expected %0d", g, e
                                  )
                                  ));
            end
          end
        end
        beat++;
        if (beat == 9) begin
          beat = 0;
          void'(q_pic.pop_front());
          void'(q_cx.pop_front());
          void'(q_cy.pop_front());
        end
      end
    end
    if (on && vif.crd_valid && vif.crd_ready) begin
      q_pic.push_back(o_pic);
      q_cx.push_back(o_cx);
      q_cy.push_back(o_cy);
      n_req++;
      on = 1'b0;
    end
  endtask

  task drive();
    if (!on && n_left != 0 && fv_mc_ut_cfg::chance(pct)) begin
      fv_mc_ut_frame             f = frames[fv_mc_ut_cfg::urand(frames.size() - 1, 0)];
      int                        l = fv_mc_ut_cfg::urand(f.nlists() - 1, 0);
      logic          [CRQ_W-1:0] d = '0;
      o_pic                                = f.pic[l];
      o_cx                                 = fv_mc_ut_cfg::urand(8 * f.w_mb + 16, 0) - 12;
      o_cy                                 = fv_mc_ut_cfg::urand(8 * f.h_mb + 16, 0) - 12;
      d[0]                                 = 1'(unsigned'(l));
      d[1+:FV_TAG_W]                       = FV_TAG_W'(unsigned'(f.tag));
      d[1+FV_TAG_W+:FV_PIX_X_W-1]          = (FV_PIX_X_W - 1)'(unsigned'(o_cx));
      d[FV_PIX_X_W+FV_TAG_W+:FV_PIX_X_W-1] = (FV_PIX_X_W - 1)'(unsigned'(o_cy));
      vif.crd_data <= d;
      on = 1'b1;
      n_left--;
    end
    vif.crd_valid <= on;
  endtask

  // Reset: requests dropped
  function void flush();
    q_pic.delete();
    q_cx.delete();
    q_cy.delete();
    beat   = 0;
    on     = 1'b0;
    n_left = 0;
    vif.crd_valid <= 1'b0;
  endfunction
endclass
