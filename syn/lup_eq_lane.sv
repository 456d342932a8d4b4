module lup_eq_lane
  import lup_pkg::*;
#(
  parameter cfg_t Cfg = CfgFr2
) (
  input  logic           clk_i,
  input  logic           rst_ni,
  input  job_ctx_array_t job_ctx_i,
  input  logic           valid_i,
  input  logic           sof_i,
  input  logic           eof_i,
  input  frame_tag_t     tag_i,
  input  cplx16_t        y_i,
  input  user_vec_t      w_i,
  input  user_terms_t    terms_i,
  input  logic           eoj_i,
  input  slot_t          eoj_slot_i,
  output logic           done_o,
  output frame_tag_t     tag_o,
  output user_vec_t      x_o,
  output user_terms_t    terms_o,
  output logic           eoj_o,
  output slot_t          eoj_slot_o,
  output stat_inc_t      stat_o
);

  ipu_out_t in;
  eq_out_t  out;

  // lane 0 only; the other lanes see zeros and leave the lane mask
  always_comb begin
    in                  = '0;
    in.valid            = valid_i;
    in.sof              = sof_i;
    in.eof              = eof_i;
    in.tag              = tag_i;
    in.tag.lane_mask    = '0;
    in.tag.lane_mask[0] = tag_i.lane_mask[0];
    in.y[0]             = y_i;
    in.w[0]             = w_i;
    in.terms[0]         = terms_i;
    in.eoj              = eoj_i;
    in.eoj_slot         = eoj_slot_i;
  end

  lup_eq #(
    .Cfg(Cfg)
  ) u_eq (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .job_ctx_i(job_ctx_i),
    .in_i     (in),
    .out_o    (out),
    .stat_o   (stat_o)
  );

  assign done_o     = out.done;
  assign tag_o      = out.tag;
  assign x_o        = out.x[0];
  assign terms_o    = out.terms[0];
  assign eoj_o      = out.eoj;
  assign eoj_slot_o = out.eoj_slot;

endmodule
