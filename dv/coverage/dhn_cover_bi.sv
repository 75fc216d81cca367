// Functional coverage of victims and the back-invalidation tracker
module dhn_cover_bi #(
    parameter dhn_pkg::dhn_cfg_t CFG = dhn_pkg::DhnFullCfg,
    localparam int unsigned BiEntries = CFG.BiEntries,
    localparam int unsigned BiW = dhn_pkg::BiIdxW
) (
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic                               alloc_valid_i,
    input dhn_pkg::bi_alloc_t                 alloc_i,
    input logic                               new_valid_i,
    input logic               [      BiW-1:0] new_idx_i,
    input logic                               done_valid_i,
    input logic               [      BiW-1:0] done_idx_i,
    input logic                               mem_fire_i,
    input dhn_pkg::mem_job_t                  mem_job_i,
    input logic               [BiEntries-1:0] valid_i
);

  import dhn_pkg::*;

  typedef enum logic [1:0] {
    SharersOne,
    SharersSeveral,
    SharersCoarse
  } sharer_class_e;

  sharer_class_e alloc_class_q;
  sharer_class_e entry_class[BiEntries];
  logic entry_dirty[BiEntries];

  covergroup cg_victim with function sample (sharer_class_e sharers, logic dirty);
    cp_sharers: coverpoint sharers {
      bins one = {SharersOne}; bins several = {SharersSeveral}; bins coarse = {SharersCoarse};
    }
    cp_data: coverpoint dirty {bins clean = {1'b0}; bins dirty = {1'b1};}
    x_sharers_data: cross cp_sharers, cp_data;
  endgroup

  covergroup cg_tracker with function sample (logic full);
    cp_full: coverpoint full {bins full = {1'b1};}
  endgroup

  cg_victim  victim_cg = new;
  cg_tracker tracker_cg = new;

  // The BI index is known a cycle after the victim, on bi_new
  always @(posedge clk_i or negedge rst_ni) begin
    int holders;
    if (!rst_ni) begin
      foreach (entry_dirty[i]) entry_dirty[i] = 1'b0;
    end else begin
      if (done_valid_i) begin
        victim_cg.sample(entry_class[int'(done_idx_i)], entry_dirty[int'(done_idx_i)]);
        entry_dirty[int'(done_idx_i)] = 1'b0;
      end
      if (mem_fire_i && mem_job_i.write && 32'(mem_job_i.home_txn) >= BiTxnBase) begin
        entry_dirty[32'(mem_job_i.home_txn)-BiTxnBase] = 1'b1;
      end
      if (new_valid_i) begin
        entry_class[int'(new_idx_i)] = alloc_class_q;
        entry_dirty[int'(new_idx_i)] = 1'b0;
      end
      if (alloc_valid_i) begin
        holders = $countones(alloc_i.entry.holders);
        alloc_class_q <= alloc_i.entry.coarse ? SharersCoarse : holders > 1 ? SharersSeveral : SharersOne;
      end
      if (valid_i == '1) tracker_cg.sample(1'b1);
    end
  end

endmodule
