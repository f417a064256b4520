module flo_rr_pick_chk #(
    parameter int WIDTH = 8
) (
    input logic [                      WIDTH-1:0] req,
    input logic [                      WIDTH-1:0] gnt,
    input logic [(WIDTH>1?$clog2(WIDTH) : 1)-1:0] gnt_idx,
    input logic                                   any
);

  always_comb begin
    if (!$isunknown(req)) begin
      gnt_one_hot :
      assert final ($onehot0(gnt))
      else $error("flo_rr_pick: grant %b not one-hot", gnt);
      gnt_in_req :
      assert final ((gnt & ~req) == '0)
      else $error("flo_rr_pick: grant %b outside request %b", gnt, req);
      any_matches :
      assert final (any == (|req) && any == (|gnt))
      else $error("flo_rr_pick: any %b for request %b", any, req);
      idx_matches :
      assert final (!any || gnt[gnt_idx])
      else $error("flo_rr_pick: index %0d disagrees with grant %b", gnt_idx, gnt);
    end
  end

endmodule

bind flo_rr_pick flo_rr_pick_chk #(
    .WIDTH(WIDTH)
) rr_pick_chk (
    .req    (req),
    .gnt    (gnt),
    .gnt_idx(gnt_idx),
    .any    (any)
);
