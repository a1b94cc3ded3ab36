// Link transmit path and replay buffer

module pza_link_tx
  import pza_pkg::*;
  import pza_link_crc_pkg::*;
#(
    parameter int unsigned DW = 32,
    parameter int unsigned QUADS = DW / QUAD_DW,
    localparam int unsigned BITS = DW * DW_BITS,
    localparam int unsigned DW_INDEX_W = $clog2(DW)
) (
    input logic clk,
    input logic rst_n,
    input logic [5:0] lane_dw,
    input logic link_up,
    input logic dl_active_q,
    input logic block_new,

    // Packed TLPs from the egress, two free DWs between packed TLPs
    input logic egress_link_valid,
    input logic [BITS-1:0] egress_link_data,
    input logic egress_link_start,
    input logic [DW_INDEX_W-1:0] egress_link_start_dw,
    input logic egress_link_end,
    input logic [DW_INDEX_W-1:0] egress_link_end_dw,
    input logic egress_link_bad_end,
    input logic egress_link_close,
    input logic egress_link_close_bad,
    output logic link_egress_ready,
    output logic link_egress_pack,

    // Ack and Nak from the receive side
    input logic rx_dllp_acknak_valid,
    input seq_t rx_dllp_acknak_seq,
    input logic rx_dllp_nak_seen,

    // Replay buffer banks
    output replay_mem_req_t [QUADS-1:0] link_replay_mem_req,
    input logic [QUADS-1:0][REPLAY_ROW_BITS-1:0] replay_link_mem_rdata,

    // Wire-image beats toward the packer
    output logic tx_beat_valid,
    output logic [DW-1:0][31:0] tx_beat_data,
    output logic tx_beat_first,
    output logic [DW_INDEX_W-1:0] tx_beat_first_dw,
    output logic tx_beat_last,
    output logic [DW_INDEX_W-1:0] tx_beat_last_dw,
    output logic tx_beat_bad,
    output logic tx_beat_close,
    output logic [DW_INDEX_W-1:0] tx_beat_close_dw,
    output logic tx_beat_close_bad,
    input logic pack_ready,
    input logic pack_empty,
    input logic dllp_waiting,
    input logic ack_soon,
    input logic dllp_starved,

    // Replay timer and status
    input logic [15:0] replay_timer_limit,
    output logic tx_all_acked,
    output logic link_phy_retrain_req,
    output logic tx_replay_timeout,
    output logic tx_replay_rollover,
    output logic tx_dl_protocol
);

  localparam int unsigned ROW_W = REPLAY_ADDR_W + 1;
  localparam int unsigned TABLE_W = REPLAY_ADDR_W;
  // Sequence DW, 4-DW header, 512-byte payload, digest and LCRC
  localparam int unsigned LARGEST_TLP_DW = 1 + 4 + 128 + 1 + 1;

  typedef logic [ROW_W-1:0] row_t;
  typedef logic [REPLAY_ADDR_W-1:0] addr_t;
  typedef logic [DW_INDEX_W-1:0] dw_index_t;

  // A beat holds one TLP start and up to two ends. With a single end, last is that end and
  // whole tells whether it belongs to the TLP started in the beat. With two ends, close is the
  // end of the TLP open when the beat began, one DW before the start, and last is the end of
  // the TLP started in the beat.
  typedef struct packed {
    logic valid;
    logic [DW-1:0][31:0] data;
    logic first;
    dw_index_t first_dw;
    logic last;
    dw_index_t last_dw;
    logic whole;
    logic bad;
    logic close;
    dw_index_t close_dw;
    logic close_bad;
    seq_t first_seq;
    seq_t last_seq;
    seq_t close_seq;
  } beat_t;

  // CRC tables
  typedef crc_matrix_t [DW-1:0] position_matrix_t;
  typedef logic [DW-1:0][31:0] seed_table_t;

  function automatic position_matrix_t position_matrices();
    position_matrix_t result;
    crc_matrix_t step = matrix_zero(32);
    crc_matrix_t current = matrix_dw();
    for (int i = DW - 1; i >= 0; i--) begin
      result[i] = current;
      current   = matrix_multiply(step, current);
    end
    return result;
  endfunction

  // The seed of a TLP whose sequence DW sits at position i, carried to the end of the beat
  function automatic seed_table_t seed_table();
    seed_table_t result;
    for (int i = 0; i < DW; i++) result[i] = lcrc_zero(LCRC_SEED, 32 * (DW - i));
    return result;
  endfunction

  localparam position_matrix_t DW_MATRIX = position_matrices();
  localparam seed_table_t SEED = seed_table();
  localparam crc_matrix_t CARRY_X4 = matrix_zero(256);
  localparam crc_matrix_t CARRY_X8 = matrix_zero(512);
  localparam crc_matrix_t CARRY_X16 = matrix_zero(1024);
  localparam crc_matrix_t BACK_1 = matrix_back(32);
  localparam crc_matrix_t BACK_2 = matrix_back(64);
  localparam crc_matrix_t BACK_4 = matrix_back(128);
  localparam crc_matrix_t BACK_8 = matrix_back(256);
  localparam crc_matrix_t BACK_16 = matrix_back(512);

  logic dl_active;

  assign dl_active = dl_active_q & link_up;

  // Pipeline moves while the packer queue has room
  logic advance;
  assign advance = pack_ready;

  // Replay control state
  typedef enum logic [1:0] {
    REPLAY_IDLE  = 2'd0,
    REPLAY_DRAIN = 2'd1,
    REPLAY_READ  = 2'd2
  } replay_state_e;

  replay_state_e replay_state_q;
  seq_t next_transmit_seq_q;
  seq_t acked_seq_q;
  row_t head_q;
  row_t tail_q;
  logic [ROW_W-1:0] rows_free_q;

  // Start and end of every stored TLP, by sequence number
  addr_t [REPLAY_ROWS-1:0] start_row_q;
  dw_index_t [REPLAY_ROWS-1:0] start_dw_q;
  row_t [REPLAY_ROWS-1:0] end_row_q;
  dw_index_t [REPLAY_ROWS-1:0] end_dw_q;
  logic [REPLAY_ROWS-1:0] end_shared_q;

  seq_t outstanding;
  assign outstanding = next_transmit_seq_q - acked_seq_q - 1'b1;

  // A TLP spans one row more than its DWs fill because it may start anywhere in a row. New
  // starts need room for two such TLPs, the one a packed beat commits to and the next.
  row_t start_margin;
  always_comb begin
    case (lane_dw)
      6'd8: start_margin = row_t'(2 * ((LARGEST_TLP_DW + 7) / 8 + 1) + 2);
      6'd16: start_margin = row_t'(2 * ((LARGEST_TLP_DW + 15) / 16 + 1) + 2);
      default: start_margin = row_t'(2 * ((LARGEST_TLP_DW + 31) / 32 + 1) + 2);
    endcase
  end

  // Framing: the stream moves up one DW, sequence and LCRC slots fill the free DWs
  typedef struct packed {
    logic valid;
    logic [DW-1:0][31:0] data;
    logic start;
    dw_index_t start_dw;
    logic stop;
    dw_index_t end_dw;
    logic bad;
    logic close;
    logic close_bad;
  } input_beat_t;

  logic in_tlp_q;
  logic spill_q;
  logic spill_carry_q;
  logic spill_bad_q;
  logic spill_pack_q;
  seq_t spill_seq_q;
  seq_t seq_q;
  logic [31:0] carry_dw_q;
  logic skid_valid_q;
  logic skid_pack_q;
  input_beat_t skid_q;
  input_beat_t offered;
  input_beat_t framed;
  logic start_allowed;
  logic accept;
  logic spill_merge;
  logic extra;
  logic take;
  dw_index_t spill_dw;
  logic [DW-1:0][31:0] shifted;
  beat_t frame_d;
  beat_t frame_q;

  assign start_allowed = dl_active & !block_new & (replay_state_q == REPLAY_IDLE) & !dllp_starved
                       & (rows_free_q >= start_margin);

  // A TLP that ends in the last two DWs pushes its LCRC slot into the next beat. The beat
  // offered then is taken without looking at it, so ready never depends on the egress: a TLP
  // packed behind at DW 1 or 2 joins the LCRC slot and may end in the same beat, and a TLP at
  // DW 0 waits one cycle in the skid register while the LCRC slot goes out alone. Packing
  // offered when the ending beat was taken covers the rows of either.
  assign link_egress_ready = advance & dl_active & !skid_valid_q
                           & (spill_q ? (start_allowed | spill_pack_q) : (in_tlp_q | start_allowed));
  assign accept = egress_link_valid & link_egress_ready;
  assign spill_dw = spill_carry_q ? dw_index_t'(1) : '0;

  assign offered = '{
          valid: accept,
          data: egress_link_data,
          start: egress_link_start,
          start_dw: egress_link_start_dw,
          stop: egress_link_end,
          end_dw: egress_link_end_dw,
          bad: egress_link_bad_end,
          close: egress_link_close,
          close_bad: egress_link_close_bad
      };
  assign framed = skid_valid_q ? skid_q : offered;
  assign spill_merge = spill_q & accept & egress_link_start
                     & (egress_link_start_dw == spill_dw + 1'b1);
  assign extra = advance & dl_active & spill_q & !spill_merge;
  assign take = advance & dl_active & !spill_q & framed.valid;

  always_comb begin
    for (int i = 0; i < DW; i++) begin
      shifted[i] = (i == 0) ? carry_dw_q : framed.data[i-1];
      if (i >= int'(lane_dw)) shifted[i] = 32'd0;
    end
  end

  // Ends and start of the framed beat. The early end belongs to the TLP open when the beat
  // began, the late end to the TLP started in it.
  logic [6:0] lcrc_at;
  logic lcrc_spills;
  logic early_end;
  dw_index_t early_dw;
  logic early_bad;
  seq_t early_seq;
  logic start_stops;
  logic late_end;
  seq_t start_seq;
  seq_t stop_seq;
  seq_t seq_next;

  assign lcrc_at = 7'(framed.end_dw) + 7'd2;
  assign lcrc_spills = framed.stop & (lcrc_at >= 7'(lane_dw));
  assign start_stops = framed.start & framed.stop & (framed.close | !in_tlp_q);
  assign late_end = start_stops & !lcrc_spills;

  always_comb begin
    early_end = 1'b0;
    early_dw  = '0;
    early_bad = 1'b0;
    early_seq = seq_q;
    start_seq = seq_q;
    if (spill_merge) begin
      early_end = 1'b1;
      early_dw  = spill_dw;
      early_bad = spill_bad_q;
      early_seq = spill_seq_q;
    end else if (framed.close) begin
      early_end = 1'b1;
      early_dw  = framed.start_dw - 1'b1;
      early_bad = framed.close_bad;
      start_seq = seq_q + seq_t'(!framed.close_bad);
    end else if (in_tlp_q && framed.stop) begin
      early_end = !lcrc_spills;
      early_dw  = dw_index_t'(lcrc_at);
      early_bad = framed.bad;
      start_seq = seq_q + seq_t'(!framed.bad);
    end
    stop_seq = start_stops ? start_seq : seq_q;
    seq_next = framed.stop ? stop_seq + seq_t'(!framed.bad) : start_seq;
  end

  always_comb begin
    frame_d = '0;
    if (extra) begin
      frame_d.valid = 1'b1;
      frame_d.data[0] = spill_carry_q ? carry_dw_q : 32'd0;
      frame_d.last = 1'b1;
      frame_d.last_dw = spill_dw;
      frame_d.bad = spill_bad_q;
      frame_d.last_seq = spill_seq_q;
    end else if (spill_merge || take) begin
      frame_d.valid = 1'b1;
      frame_d.data = shifted;
      frame_d.first = framed.start;
      frame_d.first_dw = framed.start_dw;
      frame_d.first_seq = start_seq;
      if (framed.start) frame_d.data[framed.start_dw] = {20'd0, start_seq};
      if (early_end && late_end) begin
        frame_d.close = 1'b1;
        frame_d.close_dw = early_dw;
        frame_d.close_bad = early_bad;
        frame_d.close_seq = early_seq;
      end
      if (late_end) begin
        frame_d.last = 1'b1;
        frame_d.last_dw = dw_index_t'(lcrc_at);
        frame_d.bad = framed.bad;
        frame_d.whole = 1'b1;
        frame_d.last_seq = start_seq;
      end else if (early_end) begin
        frame_d.last = 1'b1;
        frame_d.last_dw = early_dw;
        frame_d.bad = early_bad;
        frame_d.last_seq = early_seq;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_tlp_q <= 1'b0;
      spill_q <= 1'b0;
      spill_carry_q <= 1'b0;
      spill_bad_q <= 1'b0;
      spill_pack_q <= 1'b0;
      spill_seq_q <= '0;
      seq_q <= '0;
      skid_valid_q <= 1'b0;
      skid_pack_q <= 1'b0;
      frame_q <= '0;
    end else if (!dl_active) begin
      in_tlp_q <= 1'b0;
      spill_q <= 1'b0;
      spill_carry_q <= 1'b0;
      spill_bad_q <= 1'b0;
      spill_pack_q <= 1'b0;
      seq_q <= '0;
      skid_valid_q <= 1'b0;
      frame_q <= '0;
    end else if (advance) begin
      frame_q <= frame_d;
      skid_valid_q <= 1'b0;

      // Clear the LCRC slot sent alone, and hold a TLP offered at DW 0 behind it. The skidded
      // beat keeps the packing offer of the cycle it was accepted, because the egress chooses
      // the TLP behind it from that offer.
      if (extra) begin
        spill_q <= 1'b0;
        if (accept) begin
          skid_valid_q <= 1'b1;
          skid_pack_q  <= link_egress_pack;
        end
      end

      if (spill_merge || take) begin
        seq_q   <= seq_next;
        spill_q <= lcrc_spills;

        // Push the LCRC slot of the last end into the next beat
        if (lcrc_spills) begin
          spill_carry_q <= (7'(framed.end_dw) + 7'd1 == 7'(lane_dw));
          spill_bad_q   <= framed.bad;
          spill_pack_q  <= skid_valid_q ? skid_pack_q : link_egress_pack;
          spill_seq_q   <= stop_seq;
        end

        // Keep the TLP started last open unless it stopped
        if (framed.start) begin
          in_tlp_q <= !start_stops;
        end else if (framed.stop) begin
          in_tlp_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (extra & accept) skid_q <= offered;
    if (spill_merge | take) begin
      for (int i = 0; i < DW; i++) begin
        if (i == int'(lane_dw) - 1) carry_dw_q <= framed.data[i];
      end
    end
  end

  // Offer packing only while a new start is allowed and no DLLP waits or an Ack is about to
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_egress_pack <= 1'b0;
    end else begin
      link_egress_pack <= start_allowed & !dllp_waiting & !ack_soon;
    end
  end

  // CRC stage: fold the TLPs that end and the one that runs on. Entry 0 of the results
  // carries the LCRC of the last end, entry 1 that of the close.
  localparam int unsigned LAST = 0;
  localparam int unsigned CLOSE = 1;

  logic [31:0] crc_state_q;
  beat_t crc_q;
  logic [1:0][31:0] crc_result_q;
  logic [1:0][4:0] back_q;
  logic [DW-1:0][31:0] contribution;

  always_comb begin
    for (int i = 0; i < DW; i++) contribution[i] = matrix_apply(DW_MATRIX[i], frame_q.data[i]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_q <= '0;
      crc_state_q <= '0;
      crc_result_q <= '0;
      back_q <= '0;
    end else if (!dl_active) begin
      crc_q <= '0;
    end else if (advance) begin
      logic [31:0] carried;
      logic [31:0] end_sum;
      logic [31:0] close_sum;
      logic [31:0] run_sum;
      crc_matrix_t carry_matrix;
      case (lane_dw)
        6'd8: carry_matrix = CARRY_X4;
        6'd16: carry_matrix = CARRY_X8;
        default: carry_matrix = CARRY_X16;
      endcase
      carried   = matrix_apply(carry_matrix, crc_state_q);
      end_sum   = '0;
      close_sum = '0;
      run_sum   = '0;
      for (int i = 0; i < DW; i++) begin
        if ((!frame_q.whole || i >= int'(frame_q.first_dw)) && i < int'(frame_q.last_dw))
          end_sum = end_sum ^ contribution[i];
        if (i < int'(frame_q.close_dw)) close_sum = close_sum ^ contribution[i];
        if (!frame_q.first || i >= int'(frame_q.first_dw)) run_sum = run_sum ^ contribution[i];
      end
      crc_q <= frame_q;
      if (frame_q.valid) begin
        // An LCRC slot at DW 0 has nothing before it in this beat
        if (frame_q.last && frame_q.last_dw == '0) begin
          crc_result_q[LAST] <= crc_state_q;
          back_q[LAST] <= 5'(7'(DW) - 7'(lane_dw));
        end else begin
          crc_result_q[LAST] <= (frame_q.whole ? SEED[frame_q.first_dw] : carried) ^ end_sum;
          back_q[LAST] <= 5'(7'(DW) - 7'(frame_q.last_dw));
        end

        // The close ends the TLP that ran in from the beat before
        if (frame_q.close_dw == '0) begin
          crc_result_q[CLOSE] <= crc_state_q;
          back_q[CLOSE] <= 5'(7'(DW) - 7'(lane_dw));
        end else begin
          crc_result_q[CLOSE] <= carried ^ close_sum;
          back_q[CLOSE] <= 5'(7'(DW) - 7'(frame_q.close_dw));
        end

        if (frame_q.first && !frame_q.whole) begin
          crc_state_q <= SEED[frame_q.first_dw] ^ run_sum;
        end else if (!frame_q.last) begin
          crc_state_q <= carried ^ run_sum;
        end
      end
    end
  end

  // Step back over the DWs after each LCRC slot, in two stages
  beat_t back_stage_q;
  logic [1:0][31:0] back_result_q;
  logic [1:0][1:0] back_rest_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      back_stage_q  <= '0;
      back_result_q <= '0;
      back_rest_q   <= '0;
    end else if (!dl_active) begin
      back_stage_q <= '0;
    end else if (advance) begin
      back_stage_q <= crc_q;
      for (int e = 0; e < 2; e++) begin
        logic [31:0] state;
        state = crc_result_q[e];
        if (back_q[e][0]) state = matrix_apply(BACK_1, state);
        if (back_q[e][1]) state = matrix_apply(BACK_2, state);
        if (back_q[e][2]) state = matrix_apply(BACK_4, state);
        back_result_q[e] <= state;
        back_rest_q[e]   <= back_q[e][4:3];
      end
    end
  end

  // Write stage: insert the LCRCs, write the replay row, hand the beat on
  beat_t write_d;
  always_comb begin
    logic [1:0][31:0] lcrc;
    for (int e = 0; e < 2; e++) begin
      logic [31:0] state;
      state = back_result_q[e];
      if (back_rest_q[e][0]) state = matrix_apply(BACK_8, state);
      if (back_rest_q[e][1]) state = matrix_apply(BACK_16, state);
      lcrc[e] = lcrc_value(state);
    end
    write_d = back_stage_q;
    for (int i = 0; i < DW; i++) begin
      if (back_stage_q.last && i == int'(back_stage_q.last_dw)) begin
        write_d.data[i] = back_stage_q.bad ? ~lcrc[LAST] : lcrc[LAST];
      end
      if (back_stage_q.close && i == int'(back_stage_q.close_dw)) begin
        write_d.data[i] = back_stage_q.close_bad ? ~lcrc[CLOSE] : lcrc[CLOSE];
      end
    end
  end

  // Leave phy_link_up out of the replay RAM requests to keep the PHY input off the
  // RAM pins. A row written or read in the cycle the link drops is never used.
  logic write_new;
  assign write_new = advance & back_stage_q.valid & dl_active_q;

  // Register the row write, so the LCRC step back and insertion stay off the bank pins. The
  // write lands a cycle late, which is safe because a replay reads only after the pipeline has
  // drained for a cycle.
  logic write_valid_q;
  addr_t write_row_q;
  logic [DW-1:0][31:0] write_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q <= 1'b0;
    end else begin
      write_valid_q <= write_new;
    end
  end

  always_ff @(posedge clk) begin
    if (write_new) begin
      write_row_q  <= tail_q[REPLAY_ADDR_W-1:0];
      write_data_q <= write_d.data;
    end
  end

  // Replay reads one row a cycle and turns each TLP back to DW 0
  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    logic flush;
    dw_index_t shift;
    dw_index_t end_dw;
  } read_meta_t;

  read_meta_t read_q;
  row_t replay_row_q;
  seq_t replay_seq_q;
  logic replay_again_q;
  logic bubble_q;
  logic read_now;

  assign read_now = advance & (replay_state_q == REPLAY_READ) & dl_active_q & !bubble_q;

  // Replay memory requests, the port's quads side by side
  always_comb begin
    for (int q = 0; q < QUADS; q++) begin
      link_replay_mem_req[q].enable = (write_valid_q | read_now) & (q * QUAD_DW < int'(lane_dw));
      link_replay_mem_req[q].write  = write_valid_q;
      link_replay_mem_req[q].addr   = write_valid_q ? write_row_q : replay_row_q[REPLAY_ADDR_W-1:0];
      link_replay_mem_req[q].data   = write_data_q[q*QUAD_DW+:QUAD_DW];
    end
  end

  // Realign a replayed TLP: each output beat joins the rotated row and the one after it
  logic [DW-1:0][31:0] read_row;
  logic [DW-1:0][31:0] rotated;
  logic [DW-1:0][31:0] held_q;
  logic held_first_q;
  logic flush_q;
  dw_index_t flush_end_q;
  logic [5:0] rotate_mask;

  assign rotate_mask = lane_dw - 1'b1;

  always_comb begin
    for (int q = 0; q < QUADS; q++) read_row[q*QUAD_DW+:QUAD_DW] = replay_link_mem_rdata[q];
    for (int x = 0; x < DW; x++) begin
      logic [5:0] source;
      source = (6'(x) + 6'(read_q.shift)) & rotate_mask;
      rotated[x] = '0;
      for (int k = 0; k < DW; k++) begin
        if (int'(source) == k) rotated[x] = read_row[k];
      end
    end
  end

  beat_t replay_beat;
  always_comb begin
    logic [5:0] split;
    split = lane_dw - 6'(read_q.shift);
    replay_beat = '0;
    if (flush_q) begin
      replay_beat.valid = 1'b1;
      replay_beat.data = held_q;
      replay_beat.first = held_first_q;
      replay_beat.last = 1'b1;
      replay_beat.last_dw = flush_end_q;
    end else if (read_q.valid && read_q.shift == '0) begin
      replay_beat.valid = 1'b1;
      replay_beat.data = rotated;
      replay_beat.first = read_q.first;
      replay_beat.last = read_q.last;
      replay_beat.last_dw = read_q.end_dw;
    end else if (read_q.valid && !read_q.first) begin
      replay_beat.valid = 1'b1;
      for (int x = 0; x < DW; x++) replay_beat.data[x] = (6'(x) < split) ? held_q[x] : rotated[x];
      replay_beat.first = held_first_q;
      replay_beat.last = read_q.last & !read_q.flush;
      replay_beat.last_dw = dw_index_t'(6'(read_q.end_dw) + split);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_q <= 1'b0;
      held_first_q <= 1'b0;
      flush_end_q <= '0;
    end else if (!dl_active) begin
      flush_q <= 1'b0;
    end else if (advance) begin
      flush_q <= read_q.valid & read_q.flush;
      if (read_q.valid) begin
        held_first_q <= read_q.first;
        flush_end_q  <= read_q.end_dw - read_q.shift;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance & read_q.valid) held_q <= rotated;
  end

  // Beat toward the packer queue, from the replay or the write stage
  // The sequence fields are not needed past the write stage.
  /* verilator lint_off UNUSEDSIGNAL */
  beat_t beat;
  /* verilator lint_on UNUSEDSIGNAL */
  assign beat = replay_beat.valid ? replay_beat : write_d;

  assign tx_beat_valid = advance & beat.valid & dl_active;
  assign tx_beat_data = beat.data;
  assign tx_beat_first = beat.first;
  assign tx_beat_first_dw = beat.first_dw;
  assign tx_beat_last = beat.last;
  assign tx_beat_last_dw = beat.last_dw;
  assign tx_beat_bad = beat.bad;
  assign tx_beat_close = beat.close;
  assign tx_beat_close_dw = beat.close_dw;
  assign tx_beat_close_bad = beat.close_bad;

  // Ack and Nak: window check and purge through the end-row table
  seq_t ack_seq;
  seq_t ack_distance;
  logic ack_in_window;
  logic purge;
  row_t purge_head;
  logic nak_replay;

  assign ack_seq = rx_dllp_acknak_seq;
  assign ack_distance = ack_seq - acked_seq_q;
  assign ack_in_window = rx_dllp_acknak_valid & (ack_distance <= outstanding);
  assign purge = ack_in_window & (ack_distance != '0);

  // Keep the end row while a later TLP starts in it
  assign purge_head = end_row_q[ack_seq[TABLE_W-1:0]] + row_t'(!end_shared_q[ack_seq[TABLE_W-1:0]]);

  assign nak_replay = ack_in_window & rx_dllp_nak_seen & (ack_distance != outstanding);
  assign tx_dl_protocol = rx_dllp_acknak_valid & !ack_in_window & dl_active_q;

  // REPLAY_TIMER and REPLAY_NUM
  logic [15:0] replay_timer_q;
  logic [1:0] replay_num_q;
  logic timer_expired;
  logic replay_start;
  logic pipeline_empty;
  logic replay_empty;

  assign timer_expired = (replay_timer_q >= replay_timer_limit) & (outstanding != '0)
                       & (replay_state_q == REPLAY_IDLE);
  assign replay_start = (replay_state_q == REPLAY_IDLE) & (timer_expired | nak_replay);
  assign pipeline_empty = !in_tlp_q & !spill_q & !skid_valid_q & !frame_q.valid & !crc_q.valid
                        & !back_stage_q.valid;
  assign replay_empty = !read_q.valid & !flush_q;

  // Next replay position at a TLP boundary: skip TLPs purged meanwhile
  seq_t replay_next_seq;
  seq_t restart_seq;
  seq_t first_unacked;
  logic replay_done;
  logic replay_skip;
  assign replay_next_seq = replay_seq_q + 1'b1;
  assign replay_done = (replay_next_seq == next_transmit_seq_q) | (outstanding == '0);
  assign replay_skip = (replay_next_seq - acked_seq_q - 1'b1 >= outstanding);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_state_q <= REPLAY_IDLE;
      next_transmit_seq_q <= '0;
      acked_seq_q <= '1;
      head_q <= '0;
      tail_q <= '0;
      rows_free_q <= ROW_W'(REPLAY_ROWS);
      read_q <= '0;
      replay_row_q <= '0;
      replay_seq_q <= '0;
      replay_again_q <= 1'b0;
      bubble_q <= 1'b0;
      replay_timer_q <= '0;
      replay_num_q <= '0;
      link_phy_retrain_req <= 1'b0;
      tx_replay_timeout <= 1'b0;
      tx_replay_rollover <= 1'b0;
    end else if (!dl_active) begin
      replay_state_q <= REPLAY_IDLE;
      next_transmit_seq_q <= '0;
      acked_seq_q <= '1;
      head_q <= '0;
      tail_q <= '0;
      rows_free_q <= ROW_W'(REPLAY_ROWS);
      read_q <= '0;
      replay_again_q <= 1'b0;
      bubble_q <= 1'b0;
      replay_timer_q <= '0;
      replay_num_q <= '0;
      link_phy_retrain_req <= 1'b0;
      tx_replay_timeout <= 1'b0;
      tx_replay_rollover <= 1'b0;
    end else begin
      logic [ROW_W-1:0] rows_back;
      rows_back = '0;
      link_phy_retrain_req <= 1'b0;
      tx_replay_timeout <= timer_expired;
      tx_replay_rollover <= 1'b0;

      // Write a new beat, record where each TLP starts and ends
      if (write_new) begin
        tail_q <= tail_q + 1'b1;
        if (back_stage_q.first) begin
          start_row_q[back_stage_q.first_seq[TABLE_W-1:0]] <= tail_q[REPLAY_ADDR_W-1:0];
          start_dw_q[back_stage_q.first_seq[TABLE_W-1:0]]  <= back_stage_q.first_dw;
        end
        if (back_stage_q.close && !back_stage_q.close_bad) begin
          end_row_q[back_stage_q.close_seq[TABLE_W-1:0]] <= tail_q;
          end_dw_q[back_stage_q.close_seq[TABLE_W-1:0]] <= back_stage_q.close_dw;
          end_shared_q[back_stage_q.close_seq[TABLE_W-1:0]] <= 1'b1;
          next_transmit_seq_q <= back_stage_q.close_seq + 1'b1;
        end
        if (back_stage_q.last && !back_stage_q.bad) begin
          end_row_q[back_stage_q.last_seq[TABLE_W-1:0]] <= tail_q;
          end_dw_q[back_stage_q.last_seq[TABLE_W-1:0]] <= back_stage_q.last_dw;
          end_shared_q[back_stage_q.last_seq[TABLE_W-1:0]] <= back_stage_q.first
                                                              & !back_stage_q.whole;
          next_transmit_seq_q <= back_stage_q.last_seq + 1'b1;
        end
      end

      // Purge on Ack or Nak. Rows left behind by a nullified TLP after the last good one are
      // reclaimed once nothing is outstanding or in flight.
      if (purge) begin
        acked_seq_q <= ack_seq;
        head_q <= purge_head;
        rows_back = purge_head - head_q;
      end else if (outstanding == '0 && pipeline_empty && head_q != tail_q) begin
        head_q <= tail_q;
        rows_back = tail_q - head_q;
      end

      // Every framed beat takes one row. The late frame valid picks between two sums.
      rows_free_q <= (advance & frame_d.valid) ? rows_free_q + rows_back - 1'b1
                                               : rows_free_q + rows_back;

      // REPLAY_TIMER runs while TLPs wait for an Ack and no replay is under way
      if (purge | replay_start | (outstanding == '0) | (replay_state_q != REPLAY_IDLE)) begin
        replay_timer_q <= '0;
      end else begin
        replay_timer_q <= replay_timer_q + 1'b1;
      end

      // REPLAY_NUM counts replays since the last purge, rolling over retrains the link. A Nak
      // that purges clears it before its own replay counts, so that replay never rolls over.
      if (replay_start) begin
        if (replay_num_q == 2'd3 && !purge) begin
          link_phy_retrain_req <= 1'b1;
          tx_replay_rollover   <= 1'b1;
        end
        replay_num_q <= (purge ? 2'd0 : replay_num_q) + 2'd1;
      end else if (purge) begin
        replay_num_q <= '0;
      end

      if (advance) begin
        read_q   <= '0;
        bubble_q <= 1'b0;
      end

      case (replay_state_q)
        REPLAY_IDLE: begin
          if (replay_start) replay_state_q <= REPLAY_DRAIN;
        end
        REPLAY_DRAIN: begin
          if (pipeline_empty & replay_empty) begin
            if (outstanding == '0 || (purge && ack_distance == outstanding)) begin
              replay_state_q <= REPLAY_IDLE;
            end else begin
              replay_state_q <= REPLAY_READ;
              replay_seq_q   <= restart_seq;
              replay_row_q   <= {1'b0, start_row_q[restart_seq[TABLE_W-1:0]]};
              replay_again_q <= 1'b0;
            end
          end
        end
        REPLAY_READ: begin
          if (rx_dllp_acknak_valid & rx_dllp_nak_seen & ack_in_window) replay_again_q <= 1'b1;
          if (read_now) begin
            logic first_row;
            logic last_row;
            dw_index_t shift;
            dw_index_t end_dw;
            first_row = (replay_row_q[REPLAY_ADDR_W-1:0] == start_row_q[replay_seq_q[TABLE_W-1:0]]);
            last_row = (replay_row_q[REPLAY_ADDR_W-1:0]
                     == end_row_q[replay_seq_q[TABLE_W-1:0]][REPLAY_ADDR_W-1:0]);
            shift = start_dw_q[replay_seq_q[TABLE_W-1:0]];
            end_dw = end_dw_q[replay_seq_q[TABLE_W-1:0]];
            read_q.valid <= 1'b1;
            read_q.first <= first_row;
            read_q.last <= last_row;
            read_q.flush <= last_row && shift != '0 && end_dw >= shift;
            read_q.shift <= shift;
            read_q.end_dw <= end_dw;
            bubble_q <= last_row && shift != '0 && end_dw >= shift;
            replay_row_q <= replay_row_q + 1'b1;
            if (last_row) begin
              if ((replay_again_q | !replay_done & replay_skip) & (outstanding != '0)) begin
                replay_seq_q   <= first_unacked;
                replay_row_q   <= {1'b0, start_row_q[first_unacked[TABLE_W-1:0]]};
                replay_again_q <= 1'b0;
              end else if (replay_done) begin
                replay_state_q <= REPLAY_IDLE;
              end else begin
                replay_seq_q <= replay_next_seq;
                replay_row_q <= {1'b0, start_row_q[replay_next_seq[TABLE_W-1:0]]};
              end
            end
          end
        end
        default: replay_state_q <= REPLAY_IDLE;
      endcase
    end
  end

  assign first_unacked = acked_seq_q + 1'b1;
  assign restart_seq = purge ? ack_seq + 1'b1 : first_unacked;

  assign tx_all_acked = (outstanding == '0) & pipeline_empty & replay_empty & pack_empty
                      & (replay_state_q == REPLAY_IDLE);

endmodule
