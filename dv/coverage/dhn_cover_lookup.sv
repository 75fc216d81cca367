// Functional coverage of the F5 decision
module dhn_cover_lookup #(
    parameter dhn_pkg::dhn_cfg_t CFG = dhn_pkg::DhnFullCfg,
    localparam int unsigned RegionW = dhn_pkg::RegionIdxW
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input logic                                  request_i,
    input logic                                  walk_i,
    input dhn_pkg::pipe_op_t                     op_i,
    input dhn_pkg::pipe_outcome_e                outcome_i,
    input logic                                  hit_i,
    input dhn_sf_pkg::entry_t                    entry_i,
    input logic                                  inc_valid_i,
    input dhn_pkg::region_choice_t               inc_choice_i,
    input logic                    [RegionW-1:0] inc_index_i,
    input dhn_pkg::ecc_event_t                   ecc_event_i
);

  import dhn_pkg::*;

  typedef enum logic [2:0] {
    StateInvalid,
    StateSharedOne,
    StateSharedMany,
    StateUnique,
    StateOwned,
    StateCoarse
  } state_class_e;

  typedef enum logic [2:0] {
    AtomicInvalid,
    AtomicShared,
    AtomicUniqueOwn,
    AtomicUniqueOther,
    AtomicOwned
  } atomic_state_e;

  typedef enum logic [1:0] {
    RegionMiss,
    RegionHit,
    RegionWidened,
    RegionReused
  } region_class_e;

  int unsigned holders;
  state_class_e state_class;
  atomic_state_e atomic_state;
  region_class_e region_class;
  logic [2**RegionW-1:0] region_used_q;

  // Directory state as read
  always_comb begin
    holders = CFG.PointerDir ? 32'(entry_i.count) : $countones(entry_i.presence);
    if (!hit_i || entry_i.state == DirI) begin
      state_class = StateInvalid;
    end else if (CFG.PointerDir && entry_i.coarse) begin
      state_class = StateCoarse;
    end else begin
      case (entry_i.state)
        DirS: state_class = holders > 1 ? StateSharedMany : StateSharedOne;
        DirU: state_class = StateUnique;
        default: state_class = StateOwned;
      endcase
    end
  end

  always_comb begin
    if (!hit_i || entry_i.state == DirI) begin
      atomic_state = AtomicInvalid;
    end else if (entry_i.state == DirU) begin
      atomic_state = entry_i.owner == op_i.requester ? AtomicUniqueOwn : AtomicUniqueOther;
    end else if (entry_i.state == DirO) begin
      atomic_state = AtomicOwned;
    end else begin
      atomic_state = AtomicShared;
    end
  end

  // Region outcome
  always_comb begin
    if (inc_valid_i && inc_choice_i.kind == RegWiden) begin
      region_class = RegionWidened;
    end else if (inc_valid_i && inc_choice_i.kind == RegFree && region_used_q[inc_index_i]) begin
      region_class = RegionReused;
    end else begin
      region_class = op_i.region_hit ? RegionHit : RegionMiss;
    end
  end

  // A register counts as reused once it has held lines before and comes back
  // through the free list, so we remember every register ever allocated.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      region_used_q <= '0;
    end else if (inc_valid_i) begin
      region_used_q[inc_index_i] <= 1'b1;
    end
  end

  covergroup cg_request with function sample (
      dhn_pkg::req_op_e op, state_class_e state, region_class_e region
  );
    cp_op: coverpoint op {
      bins read_shared = {ReqReadShared};
      bins read_unique = {ReqReadUnique};
      bins clean_unique = {ReqCleanUnique};
      bins make_unique = {ReqMakeUnique};
      bins write_back = {ReqWriteBackFull};
      bins evict = {ReqEvict};
      bins atomic_add = {ReqAtomicAdd};
      bins atomic_swap = {ReqAtomicSwap};
      bins atomic_compare = {ReqAtomicCompare};
      bins atomic_min = {ReqAtomicMin};
      bins atomic_max = {ReqAtomicMax};
      bins io_read = {ReqIoRead};
      bins io_write_full = {ReqIoWriteFull};
      bins io_write_part = {ReqIoWritePart};
    }
    cp_state: coverpoint state {
      bins invalid = {StateInvalid};
      bins shared_one = {StateSharedOne};
      bins shared_many = {StateSharedMany};
      bins unique_owner = {StateUnique};
      bins owned = {StateOwned};
      bins coarse = {StateCoarse};
    }
    cp_region: coverpoint region {
      bins miss = {RegionMiss};
      bins hit = {RegionHit};
      bins widened = {RegionWidened};
      bins reused = {RegionReused};
    }
    x_op_state: cross cp_op, cp_state;
    x_op_region: cross cp_op, cp_region;
  endgroup

  covergroup cg_atomic_state with function sample (dhn_pkg::req_op_e op, atomic_state_e state);
    cp_op: coverpoint op {
      bins add = {ReqAtomicAdd};
      bins swap = {ReqAtomicSwap};
      bins compare = {ReqAtomicCompare};
      bins min = {ReqAtomicMin};
      bins max = {ReqAtomicMax};
    }
    cp_state: coverpoint state {
      bins invalid = {AtomicInvalid};
      bins shared = {AtomicShared};
      bins unique_own = {AtomicUniqueOwn};
      bins unique_other = {AtomicUniqueOther};
      bins owned = {AtomicOwned};
    }
    x_op_state: cross cp_op, cp_state;
  endgroup

  covergroup cg_outcome with function sample (dhn_pkg::pipe_outcome_e outcome);
    cp_outcome: coverpoint outcome {
      bins proceed = {OutProceed};
      bins replay = {OutReplay};
      bins own_line_under_bi = {OutSleepBi};
      bins set_full_wait = {OutWait};
    }
  endgroup

  covergroup cg_ecc with function sample (logic wide, logic uncorrectable, logic walk);
    cp_array: coverpoint wide {bins narrow = {1'b0}; bins wide = {1'b1};}
    cp_error: coverpoint uncorrectable {bins single = {1'b0}; bins double = {1'b1};}
    cp_finder: coverpoint walk {bins request = {1'b0}; bins walk = {1'b1};}
    x_array_error_finder: cross cp_array, cp_error, cp_finder;
  endgroup

  cg_request request_cg = new;
  cg_atomic_state atomic_state_cg = new;
  cg_outcome outcome_cg = new;
  cg_ecc ecc_cg = new;

  // Sampling
  always @(posedge clk_i) begin
    if (rst_ni && request_i) begin
      outcome_cg.sample(outcome_i);
      if (outcome_i == OutProceed && op_i.pass == PassLookup) begin
        request_cg.sample(op_i.op, state_class, region_class);
        if (is_atomic(op_i.op)) atomic_state_cg.sample(op_i.op, atomic_state);
      end
    end
    if (rst_ni && ecc_event_i.valid) begin
      ecc_cg.sample(ecc_event_i.wide, ecc_event_i.uncorrectable, walk_i);
    end
  end

endmodule
