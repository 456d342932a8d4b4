module lup_gls_check
  import lup_pkg::*;
(
  input logic        clk_i,
  input logic        rst_ni,
  input apb_rsp_t    apb_rsp_i,
  input axi_rd_req_t axi_rd_req_i,
  input axi_wr_req_t axi_wr_req_i,
  input logic        irq_i
);

  localparam int unsigned Controls = 8;
  localparam int unsigned MaxReports = 10;

  // the bench first asserts its reset at 1 ns
  localparam realtime StartSample = 0.5ns;

  localparam string ControlNames[Controls] = '{
      "irq",
      "b_ready",
      "w_valid",
      "aw_valid",
      "r_ready",
      "ar_valid",
      "pslverr",
      "pready"
  };

  logic [Controls-1:0] control;
  bit started_unknown;
  int unsigned edges_checked;
  int unsigned unknown_edges;

  assign control = {
    apb_rsp_i.pready,
    apb_rsp_i.pslverr,
    axi_rd_req_i.ar_valid,
    axi_rd_req_i.r_ready,
    axi_wr_req_i.aw_valid,
    axi_wr_req_i.w_valid,
    axi_wr_req_i.b_ready,
    irq_i
  };

  function automatic string unknown_names(logic [Controls-1:0] value);
    string names = "";
    for (int i = 0; i < Controls; i++) begin
      if ($isunknown(value[i])) names = {names, " ", ControlNames[i]};
    end
    return names;
  endfunction

  // before any reset, so that the run is seen to start from x
  initial begin
    #(StartSample);
    started_unknown = $isunknown(control);
    $display("gls check: before reset the control outputs are %b", control);
  end

  // every clock edge once the reset port is released
  always @(posedge clk_i) begin
    if (rst_ni === 1'b1) begin
      edges_checked++;
      if ($isunknown(control)) begin
        unknown_edges++;
        if (unknown_edges <= MaxReports) begin
          $error("gls check: unknown control outputs after reset:%s", unknown_names(control));
        end
      end
    end
  end

  final begin
    $display("gls check: %0d edges after reset, %0d with unknown control outputs", edges_checked,
             unknown_edges);
    if (!started_unknown) begin
      $error(
          "gls check: no control output was unknown before reset, so the run did not start from x");
    end else if (edges_checked == 0) begin
      $error("gls check: the reset was never released");
    end else if (unknown_edges == 0) begin
      $display("GLS RESET CHECK PASSED");
    end
  end

endmodule
