// L2 model with an inclusive directory for this port, other-hart probes and fill error injection.
module lsu_l2
  import lcr_pkg::*;
  import lcr_ref_pkg::*;
  import lsu_tb_pkg::*;
#(
    // Cycles from a probe's handshake to the first beat of its answer. A wait for the release-ack
    // of the probed line is not counted, because the L2 decides that delay.
    parameter int PROBE_ANSWER_BOUND = 637
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic      acq_valid_i,
    output logic      acq_ready_o,
    input  lcr_acq_t  acq_i,
    output logic      gnt_valid_o,
    input  logic      gnt_ready_i,
    output lcr_gnt_t  gnt_o,
    input  logic      gack_valid_i,
    output logic      gack_ready_o,
    input  lcr_gack_t gack_i,
    output logic      prb_valid_o,
    input  logic      prb_ready_i,
    output lcr_prb_t  prb_o,
    input  logic      pack_valid_i,
    output logic      pack_ready_o,
    input  lcr_pack_t pack_i,
    input  logic      rel_valid_i,
    output logic      rel_ready_o,
    input  lcr_rel_t  rel_i,
    output logic      rack_valid_o,
    input  logic      rack_ready_i,
    output lcr_rack_t rack_o,
    input  logic      link_reset_req_i,
    output logic      link_reset_ack_o
);

  // RESPONSES IN FLIGHT
  typedef struct {
    longint unsigned due;
    lcr_gnt_op_e op;
    logic [SOURCE_W-1:0] source;
    longint unsigned line;  // byte address for uncached responses
    logic [63:0] data;
    bit denied;
  } response_t;

  typedef struct {
    longint unsigned line;
    lcr_mesi_e state;
  } awaited_t;

  response_t responses[$];
  bit response_active;
  response_t current;
  bit current_beat;
  lcr_gnt_t beat_payload;
  bit beat_offered;

  awaited_t awaiting_ack[int];  // by sink
  bit source_busy[int];
  int next_sink;

  probe_req_t probe_waiting[$];
  probe_req_t probe_sent[longint unsigned];
  bit probe_offered;
  lcr_prb_t probe_payload;
  bit release_seen_during_probe[longint unsigned];
  bit probe_in_release[longint unsigned];  // probe sent while the line's release-ack was due
  bit request_held[longint unsigned];  // queued probe counted as waiting for a grant-ack

  // The L1 may miss again on a line it has just answered a probe for, so its acquire can
  // arrive before the probe answer. Such an acquire waits here until the answer is in.
  lcr_acq_t acquire_deferred[longint unsigned];
  int acquires_of[longint unsigned];  // ACQ_S and ACQ_M per line
  lcr_acq_op_e first_acquire[longint unsigned];

  typedef struct {
    longint unsigned due;
    lcr_pack_t first;
    bit with_data;
    lcr_pack_t second;
  } pack_arrival_t;
  pack_arrival_t pack_arrivals[$];

  // Partial messages from the L1
  bit pack_second;
  lcr_pack_t pack_first;
  bit rel_second;
  lcr_rel_t rel_first;

  longint unsigned rack_due[longint unsigned];
  bit rack_offered;
  lcr_rack_t rack_payload;

  // Link reset
  bit link_up;
  longint unsigned reset_rise_edge;
  int ack_delay;
  longint unsigned last_grant_edge;

  // Statistics
  int unsigned grants;
  int unsigned puts;
  bit put_corrupt[longint unsigned];  // corrupt flag of the last put of each device byte
  int unsigned probes;
  int unsigned releases;
  int unsigned injected;
  int unsigned link_resets;
  int unsigned acquires_deferred;
  int unsigned probes_after_gack;  // probes that waited for a grant-ack
  int unsigned probes_in_release;
  int unsigned releases_in_probe;
  int unsigned answers_overtaken;  // release taken ahead of an answer sent before it
  int unsigned probes_held_by_release;  // release taken ahead of an answer held for its ack
  int unsigned lost_set_answers;  // corrupt answers of a set that lost an M line
  int unsigned lost_reacquires;  // acquires of a lost line from an owner entry, granted corrupt
  int unsigned probes_on_grant;
  int unsigned messages_dropped;
  longint unsigned link_up_edge;
  longint unsigned first_acquire_edge;  // first acquire after the last link reset

  // KNOBS OF THIS MODEL
  int probe_answer_bound;  // +probe_answer_bound=N replaces the parameter
  int grant_beat_gap = 0;  // idle cycles between the two beats of a grant, +grant_beat_gap=N
  int grant_latency_m = -1;  // latency of ACQ_M grants alone, -1 to use grant_latency
  logic [7:0] single_error_words[longint unsigned];  // words of a line whose next fill gets one bad bit

  // PROBE ANSWER TIME
  longint unsigned probe_clock_start[longint unsigned];  // handshake, or release-ack of a waiting probe
  int gap_left;
  int unsigned probes_timed;
  int unsigned probe_wait_worst;
  longint unsigned probe_wait_worst_line;

  function automatic longint unsigned line_of(logic [LINE_ADDR_W-1:0] line);
    return longint'(line);
  endfunction

  // FILL BEATS
  function automatic lcr_gnt_t make_beat(response_t response, bit beat);
    lcr_gnt_t payload = '0;
    payload.op = response.op;
    payload.source = response.source;
    payload.beat = beat;
    if (response.op == GNT_DATA || response.op == GNT_PUTACK) begin
      payload.data[63:0] = response.data;
      payload.denied = response.denied;
      return payload;
    end
    payload.sink = SINK_W'(next_sink);
    for (int w = 0; w < 4; w++) begin
      logic [63:0] word;
      longint unsigned pa = (response.line << 6) + beat * 32 + w * 8;
      for (int b = 0; b < 8; b++) word[8*b+:8] = l2_mem.read(pa + b);
      payload.data[64*w+:64] = word;
      payload.ecc[8*w+:8] = ecc_encode(word);
    end
    if (ue_lines.exists(response.line) && ue_lines[response.line]) payload.corrupt = 1;
    if (single_error_words.exists(response.line)) begin
      for (int w = 0; w < 4; w++) begin
        if (single_error_words[response.line][4*beat+w]) begin
          flip(payload, w, urange(0, 63));
          single_error_words[response.line][4*beat+w] = 0;
          injected++;
        end
      end
      if (single_error_words[response.line] == 0) single_error_words.delete(response.line);
    end
    if (fill_errors() > 0 && chance(fill_errors())) begin
      int word = urange(0, 3);
      int kind = fill_double_errors ? urange(0, 5) : 0;
      int first = urange(0, 71);
      int second = (first + urange(1, 71)) % 72;
      injected++;
      if (kind <= 2) flip(payload, word, first);
      else if (kind <= 4) begin
        flip(payload, word, first);
        flip(payload, word, second);
        ue_lines[response.line] = 0;
      end else begin
        payload.corrupt = 1;
        ue_lines[response.line] = 0;
      end
    end
    return payload;
  endfunction

  function automatic void flip(ref lcr_gnt_t payload, input int word, input int bit_index);
    if (bit_index < 64) payload.data[64*word+bit_index] ^= 1'b1;
    else payload.ecc[8*word+bit_index-64] ^= 1'b1;
  endfunction

  // Words sent back by the L1 carry a correct check byte unless the beat is marked corrupt.
  function automatic void take_beat(longint unsigned line, bit beat, logic [BEAT_W-1:0] data,
                                    logic [BEAT_ECC_W-1:0] ecc, bit corrupt, string what);
    if (corrupt) begin
      ue_lines[line] = 1;
      return;
    end
    for (int w = 0; w < 4; w++) begin
      check(ecc[8*w+:8] == ecc_encode(data[64*w+:64]), $sformatf(
            "%s of line %h beat %0d word %0d: check byte %h, expected %h",
            what,
            line << 6,
            beat,
            w,
            ecc[8*w+:8],
            ecc_encode(
                data[64*w+:64]
            )
            ));
      for (int b = 0; b < 8; b++)
      l2_mem.write((line << 6) + beat * 32 + w * 8 + b, data[64*w+8*b+:8]);
    end
  endfunction

  // OTHER HARTS
  function automatic void other_hart_writes(longint unsigned line, int count);
    for (int n = 0; n < count; n++) begin
      longint unsigned pa = (line << 6) + 8 * (2 * urange(0, 3) + 1) + urange(0, 7);
      byte unsigned value = 8'($urandom);
      model.other_write(pa, value);
      l2_mem.write(pa, value);
    end
    if (count > 0) other_sharer[line] = 1;
  endfunction

  function automatic bit probe_ready_for(probe_req_t request);
    return !acquire_open.exists(request.line) && !probe_open.exists(request.line) &&
        !probe_sent.exists(request.line);
  endfunction

  // Takes a queued probe request and either sends it or, if this L1 does not hold the line,
  // completes it at once.
  function automatic void start_probe();
    for (int i = 0; i < probe_waiting.size(); i++) begin
      probe_req_t request = probe_waiting[i];
      if (!probe_ready_for(request)) begin
        if (acquire_open.exists(request.line) && !request_held.exists(request.line)) begin
          request_held[request.line] = 1;
          probes_after_gack++;
        end
        continue;
      end
      probe_waiting.delete(i);
      request_held.delete(request.line);
      if (dir_state(request.line) == MESI_I && !release_open.exists(request.line)) begin
        if (request.op == PRB_TO_I) other_hart_writes(request.line, request.writes);
        probes_done++;
        return;
      end
      probe_sent[request.line] = request;
      probe_open[request.line] = 1;
      release_seen_during_probe[request.line] = 0;
      probe_in_release[request.line] = release_open.exists(request.line);
      if (release_open.exists(request.line)) probes_in_release++;
      probe_offered = 1;
      probe_payload.op = request.op;
      probe_payload.line = LINE_ADDR_W'(request.line);
      probes++;
      return;
    end
  endfunction

  function automatic void finish_probe(lcr_pack_t first, bit with_data, lcr_pack_t second);
    longint unsigned line = line_of(first.line);
    probe_req_t request = probe_sent[line];
    lcr_mesi_e state = dir_state(line);
    bit raced = release_seen_during_probe[line];
    // A set that lost an M line answers a probe of an absent line with had I and two corrupt beats.
    bit lost_answer = with_data && first.had == MESI_I && first.corrupt && second.corrupt;
    bit owner = state inside {MESI_E, MESI_M} && !raced;
    // A clean line that a test lost to tag errors is answered as absent, which the L2 must accept.
    bit lost_clean = lost_lines.exists(line) && !with_data && first.had == MESI_I;
    if (raced && first.had == MESI_I) probes_held_by_release++;
    else if (raced) answers_overtaken++;
    // A release that overtook this answer already set the entry to I, so the answer only
    // delivers its data.
    if (raced) state = MESI_M;
    case (state)
      MESI_S:
      check(first.had == MESI_S || lost_answer || lost_clean, $sformatf(
            "probe answer for line %h had %0d, directory S", line << 6, first.had));
      MESI_E:
      check(first.had inside {MESI_E, MESI_M} || lost_answer || lost_clean, $sformatf(
            "probe answer for line %h had %0d, directory E", line << 6, first.had));
      MESI_M:
      check(raced || first.had == MESI_M || lost_answer, $sformatf(
            "probe answer for line %h had %0d, directory M", line << 6, first.had));
      default:
      check(first.had == MESI_I, $sformatf(
            "probe answer for line %h had %0d, directory I", line << 6, first.had));
    endcase
    check(with_data == (first.had == MESI_M) || lost_answer, $sformatf(
          "probe answer for line %h with had %0d %s data",
          line << 6,
          first.had,
          with_data ? "carries" : "lacks"
          ));
    if (lost_answer) begin
      lost_set_answers++;
      check(first.data == '0 && first.ecc == '0 && second.data == '0 && second.ecc == '0, $sformatf(
            "corrupt probe answer for line %h carries nonzero data or check bits", line << 6));
      // Only an owner's copy is stale. A sharer's copy, or one a release just brought back, is current.
      if (owner) ue_lines[line] = 1;
    end else if (with_data) begin
      take_beat(line, 0, first.data, first.ecc, first.corrupt, "probe data");
      take_beat(line, 1, second.data, second.ecc, second.corrupt, "probe data");
    end
    lost_lines.delete(line);
    if (request.op == PRB_TO_I || state == MESI_I || raced || lost_clean) dir.delete(line);
    else dir[line] = MESI_S;
    line_left_edge[line] = cycle;
    probe_sent.delete(line);
    probe_open.delete(line);
    if (request.op == PRB_TO_I) other_hart_writes(line, request.writes);
    else other_sharer[line] = 1;
    probes_done++;
    if (acquire_deferred.exists(line)) begin
      lcr_acq_t deferred = acquire_deferred[line];
      acquire_deferred.delete(line);
      take_acquire(deferred);
    end
  endfunction

  function automatic void finish_release(lcr_rel_t first, bit with_data, lcr_rel_t second);
    longint unsigned line = line_of(first.line);
    lcr_mesi_e state = dir_state(line);
    check(state != MESI_I, $sformatf("release of line %h, which this L1 does not hold", line << 6));
    check(!acquire_open.exists(line), $sformatf("release of line %h with an acquire open", line << 6
          ));
    check(first.had == state || (state == MESI_E && first.had == MESI_M) || (probe_sent.exists(line
          ) && first.had != MESI_I), $sformatf(
          "release of line %h had %0d, directory %0d", line << 6, first.had, state));
    check(with_data == (first.had == MESI_M), $sformatf(
          "release of line %h with had %0d %s data",
          line << 6,
          first.had,
          with_data ? "carries" : "lacks"
          ));
    if (with_data) begin
      take_beat(line, 0, first.data, first.ecc, first.corrupt, "release data");
      take_beat(line, 1, second.data, second.ecc, second.corrupt, "release data");
    end
    dir.delete(line);
    line_left_edge[line] = cycle;
    if (probe_sent.exists(line)) begin
      release_seen_during_probe[line] = 1;
      releases_in_probe++;
    end
    release_open[line] = 1;
    rack_due[line] = cycle + urange(rack_delay_min, rack_delay_max);
    releases++;
  endfunction

  function automatic void time_probe_answer(longint unsigned line);
    int unsigned wait_cycles;
    if (!probe_clock_start.exists(line)) return;
    wait_cycles = int'(cycle - probe_clock_start[line]);
    probe_clock_start.delete(line);
    probes_timed++;
    if (wait_cycles > probe_wait_worst) begin
      probe_wait_worst = wait_cycles;
      probe_wait_worst_line = line;
    end
    check(wait_cycles <= probe_answer_bound, $sformatf(
          "probe of line %h answered %0d cycles after its handshake, bound %0d",
          line << 6,
          wait_cycles,
          probe_answer_bound
          ));
  endfunction

  // LINK RESET
  // Drops every message in flight and every record of this port.
  function automatic void drop_everything();
    messages_dropped += responses.size() + response_active + probe_sent.size() + rack_due.size() +
        rack_offered + acquire_deferred.size() + pack_second + rel_second;
    acquire_deferred.delete();
    pack_arrivals.delete();
    request_held.delete();
    responses.delete();
    response_active = 0;
    beat_offered = 0;
    awaiting_ack.delete();
    source_busy.delete();
    foreach (probe_sent[line]) probes_done++;
    probe_sent.delete();
    probe_clock_start.delete();
    gap_left = 0;
    probe_open.delete();
    probe_offered = 0;
    pack_second = 0;
    rel_second = 0;
    rack_due.delete();
    rack_offered = 0;
    release_open.delete();
    acquire_open.delete();
    foreach (dir[line]) line_left_edge[line] = cycle;
    dir.delete();
  endfunction

  // ACQUIRE
  function automatic void take_acquire(lcr_acq_t acquire);
    longint unsigned line = acquire.addr >> 6;
    response_t response;
    int latency = grant_latency + ((grant_jitter > 0) ? urange(
        0, 2 * grant_jitter
    ) - grant_jitter : 0);
    response.line   = line;
    response.source = acquire.source;
    response.data   = 0;
    response.denied = 0;
    case (acquire.op)
      ACQ_S, ACQ_M: begin
        check(acquire.source < MSHR_NUM, $sformatf("acquire with source %0d", acquire.source));
        check(!source_busy.exists(acquire.source), $sformatf(
              "acquire from busy source %0d", acquire.source));
        check(!acquire_open.exists(line), $sformatf("second acquire for line %h", line << 6));
        check(!release_open.exists(line), $sformatf(
              "acquire for line %h before its release-ack", line << 6));
        // Only a line lost to tag errors is acquired again while this port still holds it.
        if (acquire.op == ACQ_S)
          check(dir_state(line) == MESI_I || lost_lines.exists(line), $sformatf(
                "ACQ_S for line %h held in state %0d", line << 6, dir_state(line)));
        else
          check(dir_state(line) inside {MESI_I, MESI_S} || (lost_lines.exists(line) && dir_state(
                line) inside {MESI_E, MESI_M}), $sformatf(
                "ACQ_M for line %h held in state %0d", line << 6, dir_state(line)));
        if (lost_lines.exists(line) && dir_state(line) inside {MESI_E, MESI_M}) begin
          ue_lines[line] = 1;
          lost_reacquires++;
        end
        lost_lines.delete(line);
        if (acquire.op == ACQ_M) begin
          response.op = GNT_M;
          other_sharer.delete(line);
          if (grant_latency_m >= 0) latency = grant_latency_m;
        end else response.op = other_sharer.exists(line) ? GNT_S : GNT_E;
        source_busy[acquire.source] = 1;
        acquire_open[line] = 1;
        response.due = cycle + ((latency > 2) ? latency - 2 : 0);
      end
      ACQ_GET: begin
        check(acquire.source == SOURCE_UNCACHED, "uncached get with a cached source");
        response.op = GNT_DATA;
        response.line = acquire.addr;
        response.denied = model.io_denied.exists(acquire.addr);
        for (int b = 0; b < (1 << acquire.size); b++)
        response.data[8*b+:8] = l2_mem.read(acquire.addr + b);
        response.due = cycle + urange(4, 20);
      end
      default: begin
        check(acquire.source == SOURCE_UNCACHED, "uncached put with a cached source");
        response.op = GNT_PUTACK;
        response.line = acquire.addr;
        response.denied = model.io_denied.exists(acquire.addr);
        puts++;
        for (int b = 0; b < (1 << acquire.size); b++) put_corrupt[acquire.addr+b] = acquire.corrupt;
        if (!response.denied)
          for (int b = 0; b < (1 << acquire.size); b++)
          l2_mem.write(acquire.addr + b, acquire.data[8*b+:8]);
        response.due = cycle + urange(4, 20);
      end
    endcase
    responses.push_back(response);
  endfunction

  // CLOCKED MODEL
  always @(posedge clk_i) begin
    cycle_l2_step();
  end

  task automatic cycle_l2_step();
    // Link idle from the LSU reset to the acknowledge
    if (!rst_ni) begin
      link_up = 0;
      reset_rise_edge = 0;
    end else if (!link_up) begin
      if (reset_rise_edge == 0) reset_rise_edge = cycle;
      check(!(acq_valid_i || gack_valid_i || pack_valid_i || rel_valid_i), $sformatf(
            "link channel valid before the link-reset acknowledge"));
      check(!(gnt_ready_i || prb_ready_i || rack_ready_i), $sformatf(
            "link channel ready before the link-reset acknowledge"));
      if (!link_reset_req_i && cycle == reset_rise_edge + 16)
        fail("no link-reset request within 16 cycles of the LSU reset");
      if (link_reset_ack_o && link_reset_req_i) begin
        link_up = 1;
        link_resets++;
        link_up_edge = cycle;
        first_acquire_edge = 0;
      end
    end

    // Link reset handshake
    if (link_reset_req_i) begin
      if (ack_delay < 0) begin
        drop_everything();
        ack_delay = (link_ack_delay >= 0) ? link_ack_delay : urange(1, 20);
      end else if (ack_delay > 0) ack_delay--;
      acq_ready_o <= 0;
      gack_ready_o <= 0;
      pack_ready_o <= 0;
      rel_ready_o <= 0;
      gnt_valid_o <= 0;
      prb_valid_o <= 0;
      rack_valid_o <= 0;
      link_reset_ack_o <= ack_delay == 0;
      return;
    end
    ack_delay = -1;
    link_reset_ack_o <= 0;

    // An MSHR is free again in the cycle in which the last beat of its grant is accepted, so an
    // acquire of the same edge may name it.
    if (gnt_valid_o && gnt_ready_i && beat_offered && current_beat == 1 &&
        !(current.op inside {GNT_DATA, GNT_PUTACK}))
      source_busy.delete(current.source);

    // Acquire channel
    if (acq_valid_i && acq_ready_o && link_up) begin
      longint unsigned line = acq_i.addr >> 6;
      if (first_acquire_edge == 0) first_acquire_edge = cycle;
      if (acq_i.op inside {ACQ_S, ACQ_M}) begin
        acquires_of[line] = acquires_of.exists(line) ? acquires_of[line] + 1 : 1;
        if (!first_acquire.exists(line)) first_acquire[line] = acq_i.op;
        if (probe_sent.exists(line)) begin
          check(!acquire_deferred.exists(line), $sformatf(
                "second acquire for line %h while its probe is unanswered", line << 6));
          acquire_deferred[line] = acq_i;
          acquires_deferred++;
        end else take_acquire(acq_i);
      end else take_acquire(acq_i);
    end
    if (gack_valid_i && gack_ready_o && link_up) begin
      if (!awaiting_ack.exists(gack_i.sink))
        fail($sformatf("grant-ack with unknown sink %0d", gack_i.sink));
      else begin
        awaited_t awaited = awaiting_ack[gack_i.sink];
        dir[awaited.line] = awaited.state;
        acquire_open.delete(awaited.line);
        awaiting_ack.delete(gack_i.sink);
      end
    end

    // Grant channel
    if (gnt_valid_o && gnt_ready_i && beat_offered) begin
      beat_offered = 0;
      if (current.op inside {GNT_DATA, GNT_PUTACK}) response_active = 0;
      else if (current_beat == 0) begin
        current_beat = 1;
        gap_left = grant_beat_gap;
      end else begin
        response_active = 0;
        grants++;
        last_grant_edge = cycle;
        source_busy.delete(current.source);
        awaiting_ack[next_sink] = '{
            current.line,
            current.op == GNT_M ? MESI_M : current.op == GNT_E ? MESI_E : MESI_S
        };
        next_sink = (next_sink + 1) % (1 << SINK_W);
        // Another hart asks for the line at once, and rule 1 holds the probe until the grant-ack.
        if (probe_on_grant_pct > 0 && chance(probe_on_grant_pct)) begin
          probe_waiting.push_back('{current.line, PRB_TO_I, 0});
          probes_on_grant++;
        end
      end
    end
    if (!response_active) begin
      foreach (responses[i]) begin
        if (responses[i].due <= cycle) begin
          current = responses[i];
          responses.delete(i);
          response_active = 1;
          current_beat = 0;
          break;
        end
      end
    end
    if (response_active && !beat_offered && gap_left > 0) gap_left--;
    else if (response_active && !beat_offered) begin
      while (awaiting_ack.exists(next_sink)) next_sink = (next_sink + 1) % (1 << SINK_W);
      beat_payload = make_beat(current, current_beat);
      beat_offered = 1;
    end

    // Probe channel
    if (prb_valid_o && prb_ready_i && probe_offered) begin
      probe_offered = 0;
      probe_clock_start[line_of(probe_payload.line)] = cycle;
    end
    if (probe_pct > 0 && chance(probe_pct) && probe_lines.size() > 0) begin
      probe_req_t request;
      request.line = probe_lines[urange(0, probe_lines.size()-1)];
      request.op = chance(50) ? PRB_TO_I : PRB_TO_S;
      request.writes = (request.op == PRB_TO_I && shared_lines.exists(request.line) &&
                        chance(other_write_pct)) ? urange(1, 4) : 0;
      probe_waiting.push_back(request);
    end
    while (probe_queue.size() > 0) probe_waiting.push_back(probe_queue.pop_front());
    if (!probe_offered) start_probe();

    // Probe answers
    while (pack_arrivals.size() > 0 && pack_arrivals[0].due <= cycle) begin
      pack_arrival_t arrival = pack_arrivals.pop_front();
      finish_probe(arrival.first, arrival.with_data, arrival.second);
    end
    if (pack_valid_i && pack_ready_o) begin
      longint unsigned line = line_of(pack_i.line);
      if (!pack_second) begin
        if (!probe_sent.exists(line))
          fail($sformatf("probe answer for line %h without a probe", line << 6));
        else begin
          time_probe_answer(line);
          // Rule 2: a probe that met a release is answered only after the release-ack. An
          // answer of I to a probe that a release overtook means the L1 took it in that window.
          if (probe_in_release[line] || (release_seen_during_probe[line] && pack_i.had == MESI_I))
            check(!release_open.exists(line), $sformatf(
                  "probe of line %h answered before the release-ack of its release", line << 6));
          if (pack_i.op == PACK_DATA) begin
            check(pack_i.beat == 0, "probe data starts with beat 1");
            pack_first  = pack_i;
            pack_second = 1;
          end else pack_arrivals.push_back('{cycle + pack_delay, pack_i, 0, pack_i});
        end
      end else begin
        check(pack_i.op == PACK_DATA && pack_i.beat == 1 && pack_i.line == pack_first.line,
              "second probe data beat does not follow the first");
        pack_second = 0;
        pack_arrivals.push_back('{cycle + pack_delay, pack_first, 1, pack_i});
      end
    end
    while (pack_arrivals.size() > 0 && pack_arrivals[0].due <= cycle) begin
      pack_arrival_t arrival = pack_arrivals.pop_front();
      finish_probe(arrival.first, arrival.with_data, arrival.second);
    end

    // Releases
    if (rel_valid_i && rel_ready_o) begin
      if (!rel_second) begin
        if (rel_i.op == REL_DATA) begin
          check(rel_i.beat == 0, "release data starts with beat 1");
          rel_first  = rel_i;
          rel_second = 1;
        end else finish_release(rel_i, 0, rel_i);
      end else begin
        check(rel_i.op == REL_DATA && rel_i.beat == 1 && rel_i.line == rel_first.line,
              "second release beat does not follow the first");
        rel_second = 0;
        finish_release(rel_first, 1, rel_i);
      end
    end
    if (rack_valid_o && rack_ready_i && rack_offered) begin
      rack_offered = 0;
      if (probe_clock_start.exists(line_of(rack_payload.line)))
        probe_clock_start[line_of(rack_payload.line)] = cycle;
      release_open.delete(line_of(rack_payload.line));
    end
    if (!rack_offered) begin
      foreach (rack_due[line]) begin
        if (rack_due[line] <= cycle) begin
          rack_offered = 1;
          rack_payload.line = LINE_ADDR_W'(line);
          rack_due.delete(line);
          break;
        end
      end
    end

    acq_ready_o <= link_up && chance(acq_ready_pct);
    // The L2 keeps grant-ack and probe answer ready, since the L1 may not wait on them.
    gack_ready_o <= link_up;
    pack_ready_o <= link_up;
    rel_ready_o <= link_up && chance(rel_ready_pct);
    gnt_valid_o <= beat_offered;
    gnt_o <= beat_offered ? beat_payload : '0;
    prb_valid_o <= probe_offered;
    prb_o <= probe_offered ? probe_payload : '0;
    rack_valid_o <= rack_offered;
    rack_o <= rack_offered ? rack_payload : '0;
  endtask

  initial begin
    probe_answer_bound = PROBE_ANSWER_BOUND;
    void'($value$plusargs("probe_answer_bound=%d", probe_answer_bound));
    void'($value$plusargs("grant_beat_gap=%d", grant_beat_gap));
    gap_left = 0;
    probes_timed = 0;
    probe_wait_worst = 0;
    ack_delay = -1;
    link_up = 0;
    reset_rise_edge = 0;
    acq_ready_o = 0;
    gack_ready_o = 0;
    pack_ready_o = 0;
    rel_ready_o = 0;
    gnt_valid_o = 0;
    gnt_o = '0;
    prb_valid_o = 0;
    prb_o = '0;
    rack_valid_o = 0;
    rack_o = '0;
    link_reset_ack_o = 0;
  end

  final
    $display(
        "probe answers: %0d timed, longest %0d cycles (line %h), bound %0d",
        probes_timed,
        probe_wait_worst,
        probe_wait_worst_line << 6,
        probe_answer_bound
    );

endmodule
