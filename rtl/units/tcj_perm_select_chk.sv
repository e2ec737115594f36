// Reorderer select checks

module tcj_perm_select_chk #(
    parameter int STAGES = 1,
    parameter int COPIES = 1
) (
    input logic clk,
    input logic rst_n,
    input logic soft_rst,
    input logic [STAGES-1:0][COPIES-1:0] select,
    input logic [STAGES-1:0] live
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || soft_rst);

  // Every registered copy equals the select its stage tap stands for
  for (genvar s = 0; s < STAGES; s++) begin : g_stage
    for (genvar c = 0; c < COPIES; c++) begin : g_copy
      a_select_copy :
      assert property (select[s][c] == live[s]);
    end
  end

endmodule

`ifndef FORMAL
bind tcj_perm tcj_perm_select_chk #(
    .STAGES(Checked),
    .COPIES(tcj_perm_pkg::SS_COPIES)
) u_select_chk (
    .clk(clk),
    .rst_n(rst_n),
    .soft_rst(cfg.soft_rst),
    .select(stage_select),
    .live(stage_live)
);
`endif
