// ATOMICS
int nonspec_delay_max = 6;  // grant delay after the request, in cycles
int interrupt_pct = 0;  // chance per cycle of an interrupt while an atomic waits at the head
int grant_flush_pct = 0;  // chance that a grant comes with a flush of the granted op, as from an interrupt
longint unsigned grants_flushed[K_VSTORE+1];  // by op kind
longint unsigned interrupts_before_grant;
longint unsigned interrupts_after_grant;
longint unsigned atomics_committed;
longint unsigned sc_failures;
longint unsigned atomic_traps;
int unsigned shared_atomics;  // committed LRs and AMOs of bytes that other harts write
int unsigned atomics_after_other;  // of those, ones that read another hart's write
int unsigned shared_sc_successes;  // SCs that wrote bytes that other harts write
longint unsigned atomic_values[int];  // committed results by program_ops position
longint unsigned reservation_grant_edge;  // grant and op_done of the LR that set the model's reservation
longint unsigned reservation_done_edge;
bit atomic_drain_check = 1;  // every atomic must find older stores drained
bit racy_words[longint unsigned];  // 8-byte words that other harts update too, checked by the test
int guard_of[int];  // an op that runs only when this producer returned zero, as behind a branch
bit guard_failed[int];
// A probe clears the reservation when the L1 takes it, before its answer, so the testbench records that edge.
longint unsigned probe_taken_edge[longint unsigned];

function automatic longint unsigned left_edge(longint unsigned line);
  return line_left_edge.exists(line) ? line_left_edge[line] : 0;
endfunction

function automatic longint unsigned touched_edge(longint unsigned line);
  longint unsigned taken = probe_taken_edge.exists(line) ? probe_taken_edge[line] : 0;
  return (taken > left_edge(line)) ? taken : left_edge(line);
endfunction

// Result of a producer, live or committed: 1 when known
function automatic bit result_of(int seq, output longint unsigned value);
  if (load_values.exists(seq)) begin
    value = load_values[seq];
    return 1;
  end
  if (atomic_values.exists(seq)) begin
    value = atomic_values[seq];
    return 1;
  end
  for (rob_idx_t i = head; i != tail; i++) begin
    rob_entry entry = rob[i];
    if (entry == null || entry.killed || entry.wrong_path || entry.op.seq != seq) continue;
    // A value is used only once no late cancel can void it, so its dependent issues in w+2 at the earliest.
    if (entry.op.kind == K_LOAD && entry.wb_done && cycle >= entry.wb_edge + 1 && !entry.wb_poison) begin
      value = entry.wb_data;
      return 1;
    end
    if (entry.op.is_atomic() && entry.op_done && !entry.op_poison) begin
      value = entry.op_data;
      return 1;
    end
  end
  return 0;
endfunction

function automatic bit data_ready(rob_entry entry);
  longint unsigned value;
  if (entry.wrong_path || entry.op.data_src < 0) return 1;
  return result_of(entry.op.data_src, value);
endfunction

function automatic logic [63:0] std_data(rob_entry entry);
  longint unsigned value;
  if (entry.wrong_path || entry.op.data_src < 0) return entry.op.data;
  void'(result_of(entry.op.data_src, value));
  return value + entry.op.data_add;
endfunction

// The producer has committed by now, so the program takes its final data.
function automatic void resolve_data(rob_entry entry);
  longint unsigned value;
  if (entry.op.data_src < 0) return;
  if (result_of(entry.op.data_src, value)) entry.op.data = value + entry.op.data_add;
  else fail($sformatf("%s commits before the op its data comes from", entry.op.text()));
endfunction

// An acquire op holds younger loads until it is done.
// A load with a poisoned base reads no memory and may write back at once.
function automatic void check_load_after_acquire(rob_idx_t idx, lcr_ld_wb_t wb);
  if (rob[idx].poison_base) return;
  for (rob_idx_t i = head; i != idx; i++) begin
    rob_entry entry = rob[i];
    if (entry == null || entry.killed || !entry.op.is_atomic() || !entry.op.aq) continue;
    if (!entry.op_done)
      fail($sformatf(
           "load %s wrote back (poison %b fault %b) before the older %s was done",
           rob[idx].op.text(),
           wb.poison,
           wb.fault,
           entry.op.text()
           ));
  end
endfunction

// COMPLETION
// A poisoned base or operand faults an atomic with cause 19 and tval zero, the base ahead of every other row.
function automatic ref_result_t expected_of(rob_entry entry);
  ref_result_t expected = model.evaluate(entry.op);
  if (!entry.op.is_atomic()) return expected;
  if (entry.poison_base || (!expected.fault && entry.poison_data && entry.op.kind != K_LR)) begin
    expected.fault = 1;
    expected.cause = CAUSE_HW_ERROR;
    expected.tval  = 0;
  end
  return expected;
endfunction

function automatic void atomic_done(rob_entry entry, rob_idx_t idx);
  ref_result_t expected = expected_of(entry);
  check(!entry.op_done, $sformatf("second op done for %s", entry.op.text()));
  check(idx == head || idx == prev_head, $sformatf(
        "%s done as ROB %0d away from the head %0d", entry.op.text(), idx, head));
  check(entry.sta_issued && (entry.op.kind == K_LR || entry.std_issued), $sformatf(
        "%s done before its operands issued", entry.op.text()));
  if (!op_done_i.fault)
    check(entry.nonspec_granted, $sformatf(
          "%s done without a non-speculative grant", entry.op.text()));
  if (op_done_i.fault)
    check(op_done_i.poison && op_done_i.data == 0, $sformatf(
          "faulted %s done with poison %b data %h, expected 1 and zero",
          entry.op.text(),
          op_done_i.poison,
          op_done_i.data
          ));
  // A faulted atomic reports without waiting for older stores.
  if (atomic_drain_check && !op_done_i.fault) check_drained(entry.op.text());
  entry.op_done   = 1;
  entry.op_fault  = op_done_i.fault;
  entry.op_data   = op_done_i.data;
  entry.op_poison = op_done_i.poison;
  entry.done_edge = cycle;
  if (!expected.fault) entry.left_at_done = touched_edge(expected.pa >> 6);
endfunction

// Faults known at issue raise no non-speculative request.
function automatic void atomic_trapped(rob_entry entry, ref_result_t expected);
  if (expected.fault)
    check(!entry.nonspec_asked, $sformatf(
          "%s asked for a non-speculative grant with a fault known at issue", entry.op.text()));
  atomic_traps++;
endfunction

function automatic void nonspec_granted_now(rob_entry entry);
  ref_result_t expected;
  entry.grant_edge = cycle;
  if (!entry.op.is_atomic()) return;
  expected = model.evaluate(entry.op);
  if (!expected.fault) entry.left_at_grant = left_edge(expected.pa >> 6);
endfunction

// A guarded op whose producer returned nonzero is on a mispredicted path. It is flushed and skipped, and
// the ops behind it are dispatched again.
function automatic bit guard_flush(output rob_idx_t flush_idx);
  flush_idx = head;
  for (rob_idx_t i = head; i != tail; i++) begin
    rob_entry entry = rob[i];
    longint unsigned value;
    if (entry == null || entry.killed || entry.wrong_path || !guard_of.exists(entry.op.seq))
      continue;
    if (!result_of(guard_of[entry.op.seq], value) || value == 0) continue;
    guard_failed[entry.op.seq] = 1;
    kill_from(i);
    next_seq  = entry.op.seq + 1;
    flush_idx = i;
    return 1;
  end
  return 0;
endfunction

// An interrupt while an atomic waits at the head: before the grant it flushes the atomic, which is
// dispatched again, and after the grant it waits until the atomic commits.
function automatic bit interrupt_at_head(output rob_idx_t flush_idx);
  rob_entry entry = rob[head];
  if (guard_of.size() > 0 && guard_flush(flush_idx)) return 1;
  flush_idx = head;
  if (interrupt_pct == 0 || live_count() == 0 || entry == null || entry.killed) return 0;
  if (!entry.op.is_atomic() || entry.op_done || entry.interrupt_waiting || !entry.nonspec_asked)
    return 0;
  if (!chance(interrupt_pct)) return 0;
  if (entry.nonspec_granted) begin
    entry.interrupt_waiting = 1;
    interrupts_after_grant++;
    return 0;
  end
  interrupts_before_grant++;
  kill_from(head);
  return 1;
endfunction

// COMMIT
function automatic void check_atomic(rob_entry entry);
  ref_result_t expected = expected_of(entry);
  longint unsigned old = 0;
  string why;
  ref_write_t read;
  bit after_other;
  resolve_data(entry);
  atomics_committed++;
  atomic_values[entry.op.seq] = entry.op_data;
  if (expected.fault) begin
    fail($sformatf(
         "%s committed, expected trap cause %0d tval %h",
         entry.op.text(),
         expected.cause,
         expected.tval
         ));
    return;
  end
  check(!entry.op_poison, $sformatf("%s committed with poison", entry.op.text()));
  if (racy_words.exists(expected.pa >> 3)) return;

  if (entry.op.kind == K_SC) begin
    bit matched = model.reservation_matches(entry.op, expected);
    // The line leaving after the LR was done and before the SC's grant clears the reservation. A probe taken
    // or the line leaving while either op runs may or may not.
    bit lost = entry.left_at_grant > reservation_done_edge;
    bit may_lose = entry.left_at_done > reservation_grant_edge;
    if (!matched || lost)
      check(entry.op_data == 1, $sformatf(
            "%s returned %0d, expected 1 (reservation %s)",
            entry.op.text(),
            entry.op_data,
            matched ? "lost before the SC" : "does not match"
            ));
    else if (!may_lose)
      check(entry.op_data == 0, $sformatf(
            "%s returned %0d, expected 0 with the reservation held", entry.op.text(), entry.op_data
            ));
    else
      check(entry.op_data inside {0, 1}, $sformatf(
            "%s returned %0d, expected 0 or 1", entry.op.text(), entry.op_data));
    if (entry.op_data != 0) sc_failures++;
    else begin
      check(model.check_sc_write(entry.op, expected, entry.grant_edge, why), $sformatf(
            "%s succeeded: %s", entry.op.text(), why));
      if (expected.shared_mask != 0) shared_sc_successes++;
    end
    model.apply_atomic(entry.op, expected, 0, entry.op_data == 0);
    return;
  end

  // LR and AMO return the old value, sign-extended from a word. A byte that other harts write must come
  // from a write that the word held while the atomic ran.
  if (expected.shared_mask != 0) shared_atomics++;
  after_other = 0;
  for (int b = 0; b < entry.op.bytes(); b++) begin
    if (expected.shared_mask[b]) begin
      old[8*b+:8] = entry.op_data[8*b+:8];
      check(model.check_atomic_read(
            expected.pa + b,
            entry.op_data[8*b+:8],
            entry.grant_edge,
            entry.done_edge,
            model.atomic_position[b],
            why
            ), $sformatf("%s: %s", entry.op.text(), why));
      read = model.writes[expected.pa+b][model.atomic_position[b]];
      if (!read.own && read.stamp != 0) after_other = 1;
    end else begin
      old[8*b+:8] = expected.value[8*b+:8];
      check(entry.op_data[8*b+:8] == expected.value[8*b+:8], $sformatf(
            "%s returned %h, expected %h", entry.op.text(), entry.op_data, expected.value));
    end
  end
  if (after_other) atomics_after_other++;
  check(entry.op_data == model.extend(old, entry.op.size, 0), $sformatf(
        "%s returned %h, not sign-extended", entry.op.text(), entry.op_data));
  if (entry.op.kind == K_LR) begin
    reservation_grant_edge = entry.grant_edge;
    reservation_done_edge  = entry.done_edge;
  end
  model.apply_atomic(entry.op, expected, old, 0);
endfunction
