// =============================================================================
// dmg_delta_writeback.sv : saturating delta add into the LLR store
// =============================================================================

module dmg_delta_writeback
  import dmg_pkg::*;
#(
    parameter type wb_req_t    = dmg_pkg::wb_req_t,
    parameter type group_sel_t = dmg_pkg::group_sel_t,
    parameter type group_hot_t = dmg_pkg::group_hot_t
) (
    // Clock and reset of the checks only
    input logic clk,
    input logic rst_n,

    // Request from the row processor
    input wb_req_t req,

    // Store read-modify-write
    output group_sel_t                               wb_sel,
    output group_hot_t                               wb_hot,
    input  post_t      [GROUPS-1:0][COLS-1:0][M-1:0] wb_data,
    output logic       [GROUPS-1:0][COLS-1:0]        wb_we,
    output post_t      [GROUPS-1:0][COLS-1:0][M-1:0] wb_wdata
);

  localparam int unsigned SUM_W = POST_W + 1;

  localparam logic signed [SUM_W-1:0] SUM_CEILING = SUM_W'(POST_MAX + 1);
  localparam logic signed [SUM_W-1:0] SUM_FLOOR = -SUM_CEILING;

  // ---------------------------------------------------------------------------
  // Write enables
  // ---------------------------------------------------------------------------
  assign wb_sel = req.sel;
  assign wb_hot = req.hot;

  always_comb begin
    foreach (wb_we[k, c]) begin
      wb_we[k][c] = req.valid && req.edges[k][c].present && !req.edges[k][c].pinned;
    end
  end

  // ---------------------------------------------------------------------------
  // Saturating add
  // ---------------------------------------------------------------------------
  always_comb begin
    foreach (wb_wdata[k, c, n]) begin
      logic signed [SUM_W-1:0] sum;

      sum = SUM_W'(wb_data[k][c][n]) + SUM_W'(req.delta[k][c][n]);

      // The range is symmetric, so -128 saturates to -127 as well
      if (sum >= SUM_CEILING) begin
        wb_wdata[k][c][n] = post_t'(POST_MAX);
      end else if (sum <= SUM_FLOOR) begin
        wb_wdata[k][c][n] = post_t'(-POST_MAX);
      end else begin
        wb_wdata[k][c][n] = post_t'(sum);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  localparam delta_t DELTA_MAX = delta_t'(2 * MAG_MAX);
  localparam delta_t DELTA_MIN = -DELTA_MAX;
  localparam post_t POST_FLOOR = post_t'(-POST_MAX - 1);

  logic [GROUPS-1:0][COLS-1:0] delta_bad;
  logic [GROUPS-1:0][COLS-1:0] read_bad;
  logic [GROUPS-1:0][COLS-1:0] read_unpinned;
  logic [GROUPS-1:0][COLS-1:0] write_floor;

  always_comb begin
    for (int k = 0; k < GROUPS; k++) begin
      for (int c = 0; c < COLS; c++) begin
        delta_bad[k][c]     = $isunknown(req.delta[k][c]);
        read_bad[k][c]      = $isunknown(wb_data[k][c]);
        read_unpinned[k][c] = 1'b0;
        write_floor[k][c]   = 1'b0;
        for (int n = 0; n < M; n++) begin
          if ((req.delta[k][c][n] > DELTA_MAX) || (req.delta[k][c][n] < DELTA_MIN)) begin
            delta_bad[k][c] = 1'b1;
          end
          if (wb_data[k][c][n] == POST_FLOOR) begin
            read_bad[k][c] = 1'b1;
          end
          // A pinned column holds +127 below Z and 0 from Z up. The first
          // quarter is below every Z, and each other quarter is all +127 or
          // all 0.
          if ((wb_data[k][c][n] != wb_data[k][c][n-n%QUARTER]) ||
              ((wb_data[k][c][n] != post_t'(POST_MAX)) &&
               ((n < QUARTER) || (wb_data[k][c][n] != '0)))) begin
            read_unpinned[k][c] = 1'b1;
          end
          if (wb_wdata[k][c][n] == POST_FLOOR) begin
            write_floor[k][c] = 1'b1;
          end
        end
      end
    end
  end

  a_hot_select :
  assert property (@(posedge clk) disable iff (!rst_n) req.valid |-> (req.hot == group_hot(req.sel)))
  else $error("one-hot write-back select unlike the select %h", req.sel);

  for (genvar k = 0; k < GROUPS; k++) begin : g_check_group
    for (genvar c = 0; c < COLS; c++) begin : g_check_col
      logic pinned_edge;

      assign pinned_edge = req.valid && req.edges[k][c].present && req.edges[k][c].pinned;

      a_no_write_absent :
      assert property (@(posedge clk) disable iff (!rst_n) !req.edges[k][c].present |-> !wb_we[k][c])
      else $error("write on absent edge, group %0d column %0d", k, c);

      a_no_write_pinned :
      assert property (@(posedge clk) disable iff (!rst_n) req.edges[k][c].pinned |-> !wb_we[k][c])
      else $error("write on pinned edge, group %0d column %0d", k, c);

      a_pinned_hold :
      assert property (@(posedge clk) disable iff (!rst_n) pinned_edge |-> !read_unpinned[k][c])
      else $error("pinned column of group %0d column %0d is not +127 below Z and 0 above", k, c);

      a_delta_range :
      assert property (@(posedge clk) disable iff (!rst_n) wb_we[k][c] |-> !delta_bad[k][c])
      else $error("delta of group %0d column %0d outside +-%0d or X", k, c, DELTA_MAX);

      a_read_range :
      assert property (@(posedge clk) disable iff (!rst_n) wb_we[k][c] |-> !read_bad[k][c])
      else $error("stored posterior of group %0d column %0d is -128 or X", k, c);

      a_write_range :
      assert property (@(posedge clk) disable iff (!rst_n) wb_we[k][c] |-> !write_floor[k][c])
      else $error("write-back of group %0d column %0d holds -128", k, c);
    end
  end
`endif

endmodule
