// Page-table walker model answering from the shared page map, in any order.
module lsu_walker
  import lcr_pkg::*;
  import lcr_ref_pkg::*;
  import lsu_tb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic          req_valid_i,
    output logic          req_ready_o,
    input  lcr_walk_req_t req_i,
    output logic          rsp_valid_o,
    output lcr_walk_rsp_t rsp_o,
    output int unsigned   outstanding_o
);

  typedef struct {
    walk_id_t id;
    logic [VPN_W-1:0] vpn;
    longint unsigned read_due;  // the PTE is read here, so a later change is not seen
    longint unsigned due;
    bit read_done;
    lcr_walk_rsp_t rsp;
    bit probing;  // waits for the L2 to take a PTE line back from this L1
    int probes_before;
  } walk_t;

  walk_t walks[$];
  bit busy[WALKS];
  int unsigned max_outstanding;
  int unsigned requests;

  function automatic lcr_walk_rsp_t answer(walk_t walk);
    lcr_walk_rsp_t rsp = '0;
    int level;
    ref_leaf_t leaf;
    rsp.id = walk.id;
    if (!pages.lookup(walk.vpn, csr.satp_mode, level, leaf)) begin
      rsp.page_fault = 1;
      return rsp;
    end
    rsp.level = lcr_level_e'(level);
    rsp.page_fault = leaf.walk_page_fault;
    rsp.access_fault = leaf.walk_access_fault;
    rsp.pte = leaf.pte;
    if (leaf.pte_pa != 0)
      for (int b = 0; b < 8; b++) rsp.pte[8*b+:8] = l2_mem.read(leaf.pte_pa + b);
    return rsp;
  endfunction

  // The walker reads through the L2, so a PTE line that this L1 holds dirty is probed first.
  function automatic bit needs_probe(walk_t walk);
    int level;
    ref_leaf_t leaf;
    if (!pages.lookup(walk.vpn, csr.satp_mode, level, leaf) || leaf.pte_pa == 0) return 0;
    return dir_state(
        leaf.pte_pa >> 6
    ) inside {MESI_E, MESI_M} || acquire_open.exists(
        leaf.pte_pa >> 6
    );
  endfunction

  function automatic longint unsigned pte_line(walk_t walk);
    int level;
    ref_leaf_t leaf;
    void'(pages.lookup(walk.vpn, csr.satp_mode, level, leaf));
    return leaf.pte_pa >> 6;
  endfunction

  task automatic step();
    lcr_walk_rsp_t rsp = '0;
    bit respond = 0;

    if (req_valid_i && req_ready_o) begin
      walk_t walk;
      check(!busy[req_i.id], $sformatf("walk request with busy ID %0d", req_i.id));
      busy[req_i.id] = 1;
      walk.id = req_i.id;
      walk.vpn = req_i.vpn;
      walk.read_due = cycle + urange(1, walk_latency_max / 2);
      walk.due = walk.read_due + urange(1, walk_latency_max / 2);
      if (walk.due < cycle + walk_latency_min) walk.due = cycle + walk_latency_min;
      walk.read_done = 0;
      walk.probing   = 0;
      walks.push_back(walk);
      requests++;
      if (walks.size() > max_outstanding) max_outstanding = walks.size();
    end

    // Read the PTE of walks whose read is due
    foreach (walks[i]) begin
      if (walks[i].read_done || walks[i].read_due > cycle) continue;
      if (needs_probe(walks[i])) begin
        // Ask again whenever some probe finished, since the L1 may have taken the line back.
        if (!walks[i].probing || probes_done != walks[i].probes_before) begin
          probe_req_t request;
          request.line = pte_line(walks[i]);
          request.op = PRB_TO_S;
          request.writes = 0;
          probe_queue.push_back(request);
          walks[i].probing = 1;
          walks[i].probes_before = probes_done;
        end
      end else begin
        walks[i].rsp = answer(walks[i]);
        walks[i].read_done = 1;
        if (walks[i].due < cycle) walks[i].due = cycle;
      end
    end

    // Answer one due walk, picked at random among those due
    begin
      int due[$];
      foreach (walks[i]) if (walks[i].read_done && walks[i].due <= cycle) due.push_back(i);
      if (due.size() > 0) begin
        int i = due[urange(0, due.size()-1)];
        rsp = walks[i].rsp;
        respond = 1;
        busy[walks[i].id] = 0;
        walks.delete(i);
      end
    end

    outstanding_o <= walks.size();
    req_ready_o <= chance(75);
    rsp_valid_o <= respond;
    rsp_o <= rsp;
  endtask

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      if (!late_answers) walks.delete();
      foreach (busy[i]) busy[i] = 0;
      req_ready_o <= random_init ? 1'($urandom) : 1'b0;
      outstanding_o <= 0;
      rsp_valid_o <= 0;
      rsp_o <= '0;
    end else step();
  end

endmodule
