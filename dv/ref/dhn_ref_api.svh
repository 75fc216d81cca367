// Calls made by the testbench (included in dhn_ref_pkg)

  function automatic void ref_config(dhn_cfg_t value);
    ref_model::ref_config(value);
  endfunction

  function automatic void ref_begin(
      int agent, int txn, req_op_e op, line_t line, logic [5:0] offset, logic wide, logic sgn, logic [63:0] operand,
      logic [63:0] compare);
    ref_model::ref_begin(agent, txn, op, line, offset, wide, sgn, operand, compare);
  endfunction

  function automatic void ref_retry(int agent, int txn);
    ref_model::ref_retry(agent, txn);
  endfunction

  function automatic void ref_complete(int agent, int txn, line_state_e state);
    ref_model::ref_complete(agent, txn, state);
  endfunction

  function automatic bit ref_read_check(int agent, line_t line, line_data_t data);
    return ref_model::ref_read_check(agent, line, data);
  endfunction

  function automatic void ref_store(int agent, line_t line, line_data_t data);
    ref_model::ref_store(agent, line, data);
  endfunction

  function automatic bit ref_atomic_check(int agent, int txn, logic [63:0] old_value);
    return ref_model::ref_atomic_check(agent, txn, old_value);
  endfunction

  function automatic void ref_snoop(
      int agent, int home_txn, snp_op_e op, line_t line, line_state_e state_before, line_state_e state_after,
      logic data_to_home, logic dirty, logic forwarded);
    ref_model::ref_snoop(agent, home_txn, op, line, state_before, state_after, data_to_home, dirty, forwarded);
  endfunction

  function automatic void ref_agent_drop(int agent);
    ref_model::ref_agent_drop(agent);
  endfunction

  function automatic void ref_reset();
    ref_model::ref_reset();
  endfunction

  function automatic void ref_set_line(line_t line, line_data_t data);
    ref_model::ref_set_line(line, data);
  endfunction

  function automatic void ref_port_req(req_flit_t flit);
    ref_model::ref_port_req(flit);
  endfunction

  function automatic void ref_port_snp(snp_flit_t flit);
    ref_model::ref_port_snp(flit);
  endfunction

  function automatic void ref_port_rsp_in(rsp_flit_t flit);
    ref_model::ref_port_rsp_in(flit);
  endfunction

  function automatic void ref_port_rsp_out(rsp_flit_t flit);
    ref_model::ref_port_rsp_out(flit);
  endfunction

  function automatic void ref_port_dat_in(dat_flit_t flit);
    ref_model::ref_port_dat_in(flit);
  endfunction

  function automatic void ref_port_dat_out(dat_flit_t flit);
    ref_model::ref_port_dat_out(flit);
  endfunction

  function automatic void ref_port_mem_ar(mem_ax_t ax);
    ref_model::ref_port_mem_ar(ax);
  endfunction

  function automatic void ref_port_mem_aw(mem_ax_t ax);
    ref_model::ref_port_mem_aw(ax);
  endfunction

  function automatic void ref_port_mem_w(mem_w_t beat);
    ref_model::ref_port_mem_w(beat);
  endfunction

  function automatic void ref_port_mem_r(mem_r_t beat);
    ref_model::ref_port_mem_r(beat);
  endfunction

  function automatic void ref_port_mem_b(mem_b_t response);
    ref_model::ref_port_mem_b(response);
  endfunction

  function automatic void ref_port_apb(logic write, logic [ApbAddrW-1:0] addr, logic [ApbDataW-1:0] data, logic slverr);
    ref_model::ref_port_apb(write, addr, data, slverr);
  endfunction

  function automatic void ref_port_io_ar(int port, io_ax_t ax);
    ref_model::ref_port_io_ar(port, ax);
  endfunction

  function automatic void ref_port_io_aw(int port, io_ax_t ax);
    ref_model::ref_port_io_aw(port, ax);
  endfunction

  function automatic void ref_port_io_w(int port, io_w_t beat);
    ref_model::ref_port_io_w(port, beat);
  endfunction

  function automatic void ref_port_io_r(int port, io_r_t beat);
    ref_model::ref_port_io_r(port, beat);
  endfunction

  function automatic void ref_port_io_b(int port, io_b_t response);
    ref_model::ref_port_io_b(port, response);
  endfunction

  function automatic bit ref_quiet();
    return ref_model::ref_quiet();
  endfunction

  function automatic void ref_final();
    ref_model::ref_final();
  endfunction
