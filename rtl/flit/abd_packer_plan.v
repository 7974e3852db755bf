// Packer run planner: picks up to three runs for the next sequenced flit
//
// The planner walks the grant holder first and then the eligible sources in
// round-robin order, giving each new grant a quantum of four slots per weight
// step. A run overdraws its quantum when the runs after it could not fill the
// flit, and the debt comes off its later grants. A response run ends where the
// slot type changes, and the response source may then open the next run itself.
// The walk is split over two cycles. The first run is worked out a cycle ahead
// from this cycle's figures and registered, and the other two runs follow in the
// cycle of the plan.
`include "abd_defines.vh"
module abd_packer_plan (
    input  wire           clk,
    input  wire           rst_n,
    input  wire           flush,
    input  wire           link_init,
    // figures for the first run of the next plan
    input  wire [7*5-1:0] head_avail,
    input  wire [    6:0] head_eligible,
    input  wire [3*5-1:0] head_group_len,
    input  wire [3*3-1:0] head_group_type,
    input  wire [7*8-1:0] head_start_deficit,
    input  wire [7*8-1:0] head_start_debt,
    input  wire [    6:0] head_in_debt,
    input  wire [    6:0] head_weighted,
    input  wire [    3:0] head_room,
    // the same figures as registered, for the later runs
    input  wire [7*5-1:0] source_avail,
    input  wire [7*3-1:0] source_type,
    // source holds or offers more slots than it can place now
    input  wire [    6:0] source_more,
    // response slot groups of one type each, from the buffer head
    input  wire [3*5-1:0] rsp_group_len,
    input  wire [3*3-1:0] rsp_group_type,
    // arbitration state
    input  wire [7*8-1:0] quantum_table,
    input  wire [7*8-1:0] start_deficit_table,
    input  wire [7*8-1:0] start_debt_table,
    input  wire           grant_valid,
    input  wire [    2:0] grant_source,
    input  wire [    7:0] grant_deficit,
    input  wire [    2:0] last_source,
    input  wire [7*8-1:0] carry,
    // plan
    output reg  [    1:0] run_count,
    output reg  [3*3-1:0] run_source,
    output reg  [3*3-1:0] run_type,
    output reg  [2*4-1:0] run_start,
    output reg  [    3:0] fill,
    output reg  [7*5-1:0] source_used,
    output reg  [7*4-1:0] source_start,
    output reg            grant_valid_next,
    output reg  [    2:0] grant_source_next,
    output reg  [    7:0] grant_deficit_next,
    output reg  [    2:0] last_source_next,
    output reg  [7*8-1:0] carry_next
);

  localparam integer SOURCES = 7;
  localparam [2:0] SRC_RSP = 3'd2;
  // Debt beyond 64 slots is forgiven
  localparam [7:0] DEBT_FLOOR = 8'hC0;

  reg     [ 7:0] quantum                   [0:SOURCES-1];
  reg     [ 7:0] start_deficit             [0:SOURCES-1];
  reg     [ 7:0] start_debt                [0:SOURCES-1];

  reg     [ 7:0] debt;
  reg     [ 7:0] final_debt;
  reg     [ 4:0] avail                     [0:SOURCES-1];
  reg     [ 2:0] stype                     [0:SOURCES-1];
  reg     [ 4:0] glen                      [        0:2];
  reg     [ 2:0] gtype                     [        0:2];
  reg     [ 6:0] eligible;
  reg     [ 6:0] candidates;
  reg     [ 2:0] order                     [        0:2];
  reg     [ 1:0] order_count;
  reg     [ 2:0] sequence_source           [        0:2];
  reg     [ 1:0] sequence_count;
  reg            grant_continues;

  // Chain variables
  reg     [ 4:0] room;
  reg     [ 4:0] position;
  reg     [ 1:0] next_index;
  reg            stop;
  reg            rsp_continue;
  reg     [ 1:0] group;
  reg     [ 2:0] source;
  reg     [ 7:0] deficit;
  reg     [ 7:0] deficit_after;
  reg     [ 4:0] length_max;
  reg     [ 4:0] length_deficit;
  reg     [ 4:0] length;
  reg     [ 2:0] this_type;
  reg            has_follower;
  reg     [ 2:0] follower;
  reg     [ 4:0] follower_avail;
  reg     [ 2:0] follower_type;
  reg     [ 5:0] capacity;
  reg            fill_same;
  reg            fill_other;
  reg     [ 4:0] need;
  reg     [ 2:0] final_source;
  reg            fresh;
  wire    [ 6:0] in_debt = head_in_debt;
  wire    [ 6:0] weighted = head_weighted;
  reg     [ 6:0] skipped;
  reg     [ 2:0] distance;
  reg     [ 2:0] turn_distance;
  reg     [ 7:0] repaid;
  reg     [ 2:0] turn_source;
  reg     [ 7:0] final_deficit;
  reg     [ 7:0] clamp;
  reg     [ 2:0] wrapped;

  integer        i;
  integer        k;

  // First run of the next plan
  reg     [ 4:0] first_room_reg;
  reg     [ 4:0] first_position_reg;
  reg     [ 1:0] first_index_reg;
  reg            first_stop_reg;
  reg            first_rsp_continue_reg;
  reg     [ 1:0] first_group_reg;
  reg     [ 2:0] first_source_reg;
  reg     [ 7:0] first_deficit_reg;
  reg     [ 7:0] first_deficit_after_reg;
  reg     [ 7:0] first_debt_reg;
  reg     [ 2:0] first_turn_source_reg;
  reg     [ 2:0] first_final_source_reg;
  reg     [ 7:0] first_final_deficit_reg;
  reg     [ 1:0] first_run_count_reg;
  reg     [ 2:0] first_run_source_reg;
  reg     [ 2:0] first_run_type_reg;
  reg     [34:0] first_source_used_reg;
  reg     [27:0] first_source_start_reg;
  reg     [ 8:0] first_sequence_reg;
  reg     [ 1:0] first_sequence_count_reg;
  reg     [ 6:0] first_skipped_reg;
  reg     [ 4:0] first_room_next;
  reg     [ 4:0] first_position_next;
  reg     [ 1:0] first_index_next;
  reg            first_stop_next;
  reg            first_rsp_continue_next;
  reg     [ 1:0] first_group_next;
  reg     [ 2:0] first_source_next;
  reg     [ 7:0] first_deficit_next;
  reg     [ 7:0] first_deficit_after_next;
  reg     [ 7:0] first_debt_next;
  reg     [ 2:0] first_turn_source_next;
  reg     [ 2:0] first_final_source_next;
  reg     [ 7:0] first_final_deficit_next;
  reg     [ 1:0] first_run_count_next;
  reg     [ 2:0] first_run_source_next;
  reg     [ 2:0] first_run_type_next;
  reg     [34:0] first_source_used_next;
  reg     [27:0] first_source_start_next;
  reg     [ 8:0] first_sequence_next;
  reg     [ 1:0] first_sequence_count_next;
  reg     [ 6:0] first_skipped_next;


  always @* begin
    // Per-source tables for the first run
    for (i = 0; i < SOURCES; i = i + 1) begin
      quantum[i] = quantum_table[8*i+:8];
      start_deficit[i] = head_start_deficit[8*i+:8];
      start_debt[i] = head_start_debt[8*i+:8];
      avail[i] = head_avail[5*i+:5];
      stype[i] = source_type[3*i+:3];
    end
    for (i = 0; i < 3; i = i + 1) begin
      glen[i]  = head_group_len[5*i+:5];
      gtype[i] = head_group_type[3*i+:3];
    end

    // Candidates after the grant holder, weighted sources first
    eligible = head_eligible;
    grant_continues = grant_valid && eligible[grant_source];
    candidates = eligible & weighted;
    if (grant_continues) begin
      candidates[grant_source] = 1'b0;
    end
    if (candidates == 7'd0) begin
      candidates = eligible & ~weighted;
      if (grant_continues) begin
        candidates[grant_source] = 1'b0;
      end
    end

    // A source still in debt after one more quantum sits out its turn, as long
    // as someone else can go, and is credited the quantum for the turn missed
    skipped = candidates & in_debt;
    if ((candidates & ~in_debt) != 7'd0) begin
      candidates = candidates & ~in_debt;
    end else begin
      skipped = 7'd0;
    end
    order[0] = 3'd0;
    order[1] = 3'd0;
    order[2] = 3'd0;
    order_count = 2'd0;
    for (i = 1; i <= SOURCES; i = i + 1) begin
      wrapped = last_source + i[2:0];
      if ({1'b0, last_source} + i[3:0] >= 4'd7) begin
        wrapped = wrapped + 3'd1;
      end
      if (candidates[wrapped] && order_count != 2'd3) begin
        order[order_count] = wrapped;
        order_count = order_count + 2'd1;
      end
    end
    if (grant_continues) begin
      sequence_source[0] = grant_source;
      sequence_source[1] = order[0];
      sequence_source[2] = order[1];
      sequence_count = (order_count >= 2'd2) ? 2'd3 : order_count + 2'd1;
    end else begin
      sequence_source[0] = order[0];
      sequence_source[1] = order[1];
      sequence_source[2] = order[2];
      sequence_count = order_count;
    end

    // Run chain
    room = {1'b0, head_room};
    position = 5'd0;
    next_index = 2'd0;
    stop = 1'b0;
    rsp_continue = 1'b0;
    group = 2'd0;
    source = 3'd0;
    deficit = 8'd0;
    deficit_after = 8'd0;
    debt = 8'd0;
    final_debt = 8'd0;
    fresh = 1'b0;
    turn_source = last_source;
    final_source = last_source;
    final_deficit = 8'd0;
    run_count = 2'd0;
    run_source = 9'd0;
    run_type = 9'd0;
    run_start = 8'd0;
    source_used = 35'd0;
    source_start = 28'd0;
    carry_next = carry;
    for (k = 0; k < 3; k = k + 1) begin
      // Register the first run and continue from last cycle's
      if (k == 1) begin
        first_room_next = room;
        first_position_next = position;
        first_index_next = next_index;
        first_stop_next = stop;
        first_rsp_continue_next = rsp_continue;
        first_group_next = group;
        first_source_next = source;
        first_deficit_next = deficit;
        first_deficit_after_next = deficit_after;
        first_debt_next = debt;
        first_turn_source_next = turn_source;
        first_final_source_next = final_source;
        first_final_deficit_next = final_deficit;
        first_run_count_next = run_count;
        first_run_source_next = run_source[2:0];
        first_run_type_next = run_type[2:0];
        first_source_used_next = source_used;
        first_source_start_next = source_start;
        first_sequence_next = {sequence_source[2], sequence_source[1], sequence_source[0]};
        first_sequence_count_next = sequence_count;
        first_skipped_next = skipped;

        for (i = 0; i < SOURCES; i = i + 1) begin
          start_deficit[i] = start_deficit_table[8*i+:8];
          start_debt[i] = start_debt_table[8*i+:8];
          avail[i] = source_avail[5*i+:5];
        end
        for (i = 0; i < 3; i = i + 1) begin
          glen[i] = rsp_group_len[5*i+:5];
          gtype[i] = rsp_group_type[3*i+:3];
          sequence_source[i] = first_sequence_reg[3*i+:3];
        end
        sequence_count = first_sequence_count_reg;
        skipped = first_skipped_reg;
        room = first_room_reg;
        position = first_position_reg;
        next_index = first_index_reg;
        stop = first_stop_reg;
        rsp_continue = first_rsp_continue_reg;
        group = first_group_reg;
        source = first_source_reg;
        deficit = first_deficit_reg;
        deficit_after = first_deficit_after_reg;
        debt = first_debt_reg;
        final_debt = first_debt_reg;
        turn_source = first_turn_source_reg;
        final_source = first_final_source_reg;
        final_deficit = first_final_deficit_reg;
        run_count = first_run_count_reg;
        run_source = {6'd0, first_run_source_reg};
        run_type = {6'd0, first_run_type_reg};
        source_used = first_source_used_reg;
        source_start = first_source_start_reg;
        carry_next = carry;
        if (first_run_count_reg != 2'd0) begin
          clamp = (first_deficit_after_reg[7] ? first_deficit_after_reg : 8'd0) + first_debt_reg;
          if ($signed(clamp) < $signed(DEBT_FLOOR)) begin
            clamp = DEBT_FLOOR;
          end
          carry_next[8*first_source_reg+:8] = clamp;
        end
      end

      length = 5'd0;
      length_max = 5'd0;
      length_deficit = 5'd0;
      this_type = `ABD_RUN_IDLE;
      has_follower = 1'b0;
      follower = 3'd0;
      follower_avail = 5'd0;
      follower_type = `ABD_RUN_IDLE;
      capacity = 6'd0;
      need = 5'd0;
      fill_same = 1'b0;
      fill_other = 1'b0;
      clamp = 8'd0;
      if (!stop) begin
        fresh = 1'b0;
        if (rsp_continue) begin
          source  = SRC_RSP;
          deficit = deficit_after;
          group   = group + 2'd1;
        end else if ({1'b0, next_index} < {1'b0, sequence_count}) begin
          source = sequence_source[next_index];
          fresh = !(k == 0 && grant_continues);
          deficit = (k == 0 && grant_continues) ? grant_deficit : start_deficit[source];
          debt = (k == 0 && grant_continues) ? carry[8*source+:8] : start_debt[source];
          group = 2'd0;
          next_index = next_index + 2'd1;
        end else begin
          stop = 1'b1;
        end
      end
      if (room == 5'd0) begin
        stop = 1'b1;
      end
      if (!stop) begin
        // Bound and type of this run
        if (source == SRC_RSP) begin
          length_max = glen[group];
          this_type  = gtype[group];
        end else begin
          length_max = avail[source];
          this_type  = stype[source];
        end
        if (length_max > room) begin
          length_max = room;
        end
        length_deficit = deficit[7] ? 5'd0 : (deficit > {3'b000, length_max}) ? length_max : deficit[4:0];

        // The source that would follow this run
        has_follower = 1'b0;
        follower = 3'd0;
        if (k < 2) begin
          if (length_deficit == length_max && source == SRC_RSP && group != 2'd2 &&
              length_max == glen[group] && glen[group+1] != 5'd0 &&
              $signed(
                  deficit
              ) > $signed(
                  {3'b000, length_max}
              )) begin
            has_follower = 1'b1;
            follower = SRC_RSP;
          end else if ({1'b0, next_index} < {1'b0, sequence_count}) begin
            has_follower = 1'b1;
            follower = sequence_source[next_index];
          end
        end
        follower_avail = (follower == SRC_RSP) ? glen[(source == SRC_RSP) ? group + 2'd1 : 2'd0] :
            avail[follower];
        follower_type = (follower == SRC_RSP) ? gtype[(source == SRC_RSP) ? group + 2'd1 : 2'd0] :
            stype[follower];

        // Overdraw just enough that the runs after this one can fill the flit
        capacity = 6'd0;
        if (has_follower) begin
          if (k == 1) begin
            capacity = (follower_type == `ABD_RUN_CTRL) ? 6'd31 : {1'b0, follower_avail};
          end else begin
            // A response follower brings one slot group per run
            if (follower == SRC_RSP) begin
              capacity = {1'b0, follower_avail};
              if (source != SRC_RSP) begin
                capacity = capacity + {1'b0, glen[1]};
              end
            end else begin
              capacity = {1'b0, avail[follower]};
              if ({1'b0, next_index} + 3'd1 < {1'b0, sequence_count}) begin
                capacity = capacity + {1'b0, (sequence_source[next_index+2'd1] == SRC_RSP) ?
                                           glen[0] : avail[sequence_source[next_index+2'd1]]};
              end
            end
          end
        end
        need = ({1'b0, room} > capacity) ? room - capacity[4:0] : 5'd0;
        if (!has_follower) begin
          length = length_max;
        end else if (need > length_deficit) begin
          length = (need > length_max) ? length_max : need;
        end else begin
          length = length_deficit;
        end

        // A third data run must fill the flit
        if (k == 2 && this_type != `ABD_RUN_CTRL && length < room) begin
          stop = 1'b1;
        end
        if (length == 5'd0) begin
          stop = 1'b1;
        end
      end
      if (!stop) begin
        run_count = run_count + 2'd1;
        run_source[3*k+:3] = source;
        run_type[3*k+:3] = this_type;
        if (k != 0) begin
          run_start[4*(k-1)+:4] = position[3:0];
        end
        if (source != SRC_RSP || group == 2'd0) begin
          source_start[4*source+:4] = position[3:0];
        end
        source_used[5*source+:5] = source_used[5*source+:5] + length;
        position = position + length;
        room = room - length;
        deficit_after = deficit - {3'b000, length};
        rsp_continue = (source == SRC_RSP) && (length == glen[group]) && (group != 2'd2) &&
            (glen[group+1] != 5'd0) && ((!deficit_after[7] && deficit_after != 8'd0) ||
                                        {1'b0, next_index} >= {1'b0, sequence_count});

        // After the first run, the response source keeps the second run only if the
        // flit can still fill, or if handing over would not fill it either
        if (k == 0 && rsp_continue) begin
          fill_same = ({1'b0, glen[1]} >= {1'b0, room}) ||
              (glen[2] != 5'd0 && gtype[2] == `ABD_RUN_CTRL) ||
              ({1'b0, next_index} < {1'b0, sequence_count} &&
               {1'b0, avail[sequence_source[next_index]]} + {1'b0, glen[1]} >= {1'b0, room});
          fill_other = {1'b0, next_index} < {1'b0, sequence_count} &&
              ({1'b0, avail[sequence_source[next_index]]} +
               (({1'b0, next_index} + 3'd1 < {1'b0, sequence_count}) ?
                {1'b0, avail[sequence_source[next_index+2'd1]]} : 6'd0) >= {1'b0, room});
          rsp_continue = fill_same || !fill_other;
        end

        // A third response run must fill the flit or be descriptors
        if (k == 1 && rsp_continue) begin
          rsp_continue = (gtype[group+1] == `ABD_RUN_CTRL) || (glen[group+1] >= room);
        end

        // Only debt carries into the next grant
        clamp = (deficit_after[7] ? deficit_after : 8'd0) + debt;
        if ($signed(clamp) < $signed(DEBT_FLOOR)) begin
          clamp = DEBT_FLOOR;
        end
        carry_next[8*source+:8] = clamp;
        final_debt = debt;
        final_source = source;
        if (fresh) begin
          turn_source = source;
        end
        final_deficit = deficit_after;

      end
    end
    fill = position[3:0];

    // Grant for the next flit
    grant_valid_next = 1'b0;
    grant_source_next = final_source;
    grant_deficit_next = final_deficit;
    last_source_next = turn_source;

    // Pay a quantum into the debt of every source passed over on the way
    repaid = 8'd0;
    for (i = 0; i < SOURCES; i = i + 1) begin
      distance = (i[2:0] > last_source) ? i[2:0] - last_source : i[2:0] + 3'd7 - last_source;
      turn_distance = (turn_source > last_source) ? turn_source - last_source :
          turn_source + 3'd7 - last_source;
      if (skipped[i] && distance < turn_distance) begin
        repaid = carry_next[8*i+:8] + quantum[i];
        carry_next[8*i+:8] = repaid[7] ? repaid : 8'd0;
      end
    end
    if (run_count != 2'd0 && !final_deficit[7] && final_deficit != 8'd0 &&
        (source_used[5*final_source+:5] < avail[final_source] || source_more[final_source])) begin
      grant_valid_next = 1'b1;
      carry_next[8*final_source+:8] = final_debt;
    end
  end

  // A reset, flush or link initialisation leaves an empty walk, as the
  // availability register does. Only a link initialisation keeps the
  // round-robin pointer, because the grant state survives it.
  always @(posedge clk) begin
    if (!rst_n || flush || link_init) begin
      first_room_reg <= 5'd0;
      first_position_reg <= 5'd0;
      first_index_reg <= 2'd0;
      first_stop_reg <= 1'b1;
      first_rsp_continue_reg <= 1'd0;
      first_group_reg <= 2'd0;
      first_source_reg <= 3'd0;
      first_deficit_reg <= 8'd0;
      first_deficit_after_reg <= 8'd0;
      first_debt_reg <= 8'd0;
      first_turn_source_reg <= (rst_n && !flush) ? last_source : 3'd0;
      first_final_source_reg <= (rst_n && !flush) ? last_source : 3'd0;
      first_final_deficit_reg <= 8'd0;
      first_run_count_reg <= 2'd0;
      first_run_source_reg <= 3'd0;
      first_run_type_reg <= 3'd0;
      first_source_used_reg <= 35'd0;
      first_source_start_reg <= 28'd0;
      first_sequence_reg <= 9'd0;
      first_sequence_count_reg <= 2'd0;
      first_skipped_reg <= 7'd0;
    end else begin
      first_room_reg <= first_room_next;
      first_position_reg <= first_position_next;
      first_index_reg <= first_index_next;
      first_stop_reg <= first_stop_next;
      first_rsp_continue_reg <= first_rsp_continue_next;
      first_group_reg <= first_group_next;
      first_source_reg <= first_source_next;
      first_deficit_reg <= first_deficit_next;
      first_deficit_after_reg <= first_deficit_after_next;
      first_debt_reg <= first_debt_next;
      first_turn_source_reg <= first_turn_source_next;
      first_final_source_reg <= first_final_source_next;
      first_final_deficit_reg <= first_final_deficit_next;
      first_run_count_reg <= first_run_count_next;
      first_run_source_reg <= first_run_source_next;
      first_run_type_reg <= first_run_type_next;
      first_source_used_reg <= first_source_used_next;
      first_source_start_reg <= first_source_start_next;
      first_sequence_reg <= first_sequence_next;
      first_sequence_count_reg <= first_sequence_count_next;
      first_skipped_reg <= first_skipped_next;
    end
  end

endmodule
