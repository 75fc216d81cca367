// Walk engine. After reset it waits for power-good on every way, then writes
// an invalid entry into every way of every set by handing the pipeline one
// bank row a cycle, four banks in parallel. A powered-on way is written the
// same way on its own. A walk counts as done a fixed number of cycles after
// its last row is taken, which covers the pipeline's write of that row.
module dhn_pm_walk #(
    parameter dhn_pkg::dhn_cfg_t CFG = dhn_pkg::DhnFullCfg,
    localparam int unsigned NumWays = CFG.NumWays
) (
    input logic clk_i,
    input logic rst_ni,
    input logic power_good_i,

    // Way init requests
    input  logic               way_init_valid_i,
    input  logic [NumWays-1:0] way_init_ways_i,
    output logic               way_init_ready_o,
    output logic               way_init_done_o,

    // Pipeline walk port
    output logic               walk_valid_o,
    output dhn_pkg::walk_req_t walk_o,
    input  logic               walk_ready_i,

    output logic init_done_o,
    output logic work_o
);

  localparam int unsigned RowW = dhn_pkg::bank_row_w(CFG);
  localparam int unsigned NumRows = CFG.NumSets / CFG.NumBanks;
  localparam logic [RowW-1:0] LastRow = RowW'(NumRows - 1);

  // Cycles from the last row taken to done. The pipeline takes an init row
  // only while it is empty and writes it in the next cycle. We allow for the
  // full depth of F1 to F6 so that a later change there cannot let traffic in
  // ahead of a write.
  localparam int unsigned DrainCycles = 8;
  localparam int unsigned DrainW = $clog2(DrainCycles + 1);

  typedef enum logic [1:0] {
    WaitPower,
    IssueRows,
    Drain,
    Idle
  } state_e;

  state_e state_q;
  logic [RowW-1:0] row_q;
  logic [DrainW-1:0] drain_q;
  logic way_walk_q;
  logic [NumWays-1:0] ways_q;
  logic valid_q;
  logic init_done_q;
  logic way_done_q;
  logic walk_fire;
  logic last_row;

  assign walk_fire = valid_q && walk_ready_i;
  assign last_row = row_q == LastRow;
  assign way_init_ready_o = state_q == Idle;

  state_e state_d;
  logic [RowW-1:0] row_d;
  logic [DrainW-1:0] drain_d;
  logic way_walk_d;
  logic [NumWays-1:0] ways_d;
  logic valid_d;
  logic init_done_d;
  logic way_done_d;

  always_comb begin
    state_d = state_q;
    row_d = row_q;
    drain_d = drain_q;
    way_walk_d = way_walk_q;
    ways_d = ways_q;
    valid_d = valid_q;
    init_done_d = init_done_q;
    way_done_d = 1'b0;

    case (state_q)
      WaitPower: begin
        if (power_good_i) begin
          state_d = IssueRows;
          valid_d = 1'b1;
          ways_d  = '1;
        end
      end

      IssueRows: begin
        if (walk_fire) begin
          row_d = row_q + 1'b1;
          if (last_row) begin
            state_d = Drain;
            valid_d = 1'b0;
            drain_d = DrainW'(DrainCycles - 1);
          end
        end
      end

      Drain: begin
        drain_d = drain_q - 1'b1;
        if (drain_q == '0) begin
          state_d = Idle;
          init_done_d = 1'b1;
          way_done_d = way_walk_q;
        end
      end

      default: begin
        if (way_init_valid_i) begin
          state_d = IssueRows;
          valid_d = 1'b1;
          way_walk_d = 1'b1;
          ways_d = way_init_ways_i;
        end
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= WaitPower;
      row_q <= '0;
      drain_q <= '0;
      way_walk_q <= 1'b0;
      ways_q <= '0;
      valid_q <= 1'b0;
      init_done_q <= 1'b0;
      way_done_q <= 1'b0;
    end else begin
      state_q <= state_d;
      row_q <= row_d;
      drain_q <= drain_d;
      way_walk_q <= way_walk_d;
      ways_q <= ways_d;
      valid_q <= valid_d;
      init_done_q <= init_done_d;
      way_done_q <= way_done_d;
    end
  end

  always_comb begin
    walk_o = '0;
    walk_o.kind = way_walk_q ? dhn_pkg::WalkWayInit : dhn_pkg::WalkInit;
    walk_o.row = 16'(row_q);
    walk_o.ways[NumWays-1:0] = ways_q;
  end

  assign walk_valid_o = valid_q;
  assign init_done_o = init_done_q;
  assign way_init_done_o = way_done_q;

  // The engine needs its clock while anything is in progress or asked for
  assign work_o = state_q != Idle || way_done_q || way_init_valid_i;

`ifndef SYNTHESIS
  // verilog_format: off
  default clocking @(posedge clk_i); endclocking
  default disable iff (!rst_ni);

  a_walk_held: assert property (walk_valid_o && !walk_ready_i |=> walk_valid_o && $stable(walk_o));
  a_init_done_stays: assert property (init_done_o |=> init_done_o);
  a_init_first: assert property (!init_done_o |-> walk_o.kind == dhn_pkg::WalkInit);
  a_row_range: assert property (walk_valid_o |-> 32'(walk_o.row) < NumRows);
  a_way_walk_ways: assert property (walk_valid_o && walk_o.kind == dhn_pkg::WalkWayInit
      |-> walk_o.ways != '0);
  a_take_when_idle: assert property (way_init_valid_i && way_init_ready_o |=> state_q == IssueRows);
  // verilog_format: on
`endif

endmodule
