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
    input logic dl_active,
    input logic block_new,

    // TLPs from the egress
    input logic egress_link_valid,
    input logic [BITS-1:0] egress_link_data,
    input logic egress_link_start,
    input logic egress_link_end,
    input logic [DW_INDEX_W-1:0] egress_link_end_dw,
    input logic egress_link_bad_end,
    output logic link_egress_ready,

    // Ack and Nak from the receive side
    input logic rx_dllp_acknak_valid,
    input seq_t rx_dllp_acknak_seq,
    input logic rx_dllp_nak_seen,

    // Replay buffer banks
    output replay_mem_req_t [QUADS-1:0] link_replay_mem_req,
    input logic [QUADS-1:0][REPLAY_ROW_BITS-1:0] replay_link_mem_rdata,

    // TLP beats toward the packer, each TLP from DW 0
    output logic tx_beat_valid,
    output logic [DW-1:0][31:0] tx_beat_data,
    output logic tx_beat_first,
    output logic tx_beat_last,
    output logic [DW_INDEX_W-1:0] tx_beat_end,
    output logic tx_beat_bad,
    input logic pack_ready,
    input logic pack_empty,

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

  typedef logic [ROW_W-1:0] row_t;

  typedef struct packed {
    logic valid;
    logic [DW-1:0][31:0] data;
    logic first;
    logic last;
    logic [DW_INDEX_W-1:0] lcrc_pos;
    logic bad;
    seq_t seq;
    row_t reserved;
  } beat_t;

  // CRC tables
  typedef crc_matrix_t [DW-1:0] position_matrix_t;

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

  localparam position_matrix_t DW_MATRIX = position_matrices();
  localparam logic [31:0] FIRST_SEED = lcrc_zero(LCRC_SEED, 32 * DW);
  localparam crc_matrix_t CARRY_X4 = matrix_zero(256);
  localparam crc_matrix_t CARRY_X8 = matrix_zero(512);
  localparam crc_matrix_t CARRY_X16 = matrix_zero(1024);
  localparam crc_matrix_t BACK_1 = matrix_back(32);
  localparam crc_matrix_t BACK_2 = matrix_back(64);
  localparam crc_matrix_t BACK_4 = matrix_back(128);
  localparam crc_matrix_t BACK_8 = matrix_back(256);
  localparam crc_matrix_t BACK_16 = matrix_back(512);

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
  seq_t assign_seq_q;
  row_t head_q;
  row_t tail_q;
  row_t tlp_start_row_q;
  logic [ROW_W-1:0] rows_free_q;
  row_t [REPLAY_ROWS-1:0] end_row_q;
  logic [REPLAY_ROWS-1:0][DW_INDEX_W-1:0] end_pos_q;

  seq_t outstanding;
  assign outstanding = next_transmit_seq_q - acked_seq_q - 1'b1;

  // Rows a TLP needs from its header, sequence DW and LCRC included
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the format, length and digest bits of header DW 0 size a TLP.
  function automatic row_t rows_needed(logic [31:0] header_dw0, logic [5:0] lanes);
    logic [11:0] total;
    logic [10:0] length;
    length = (header_dw0[9:0] == 10'd0) ? 11'd1024 : {1'b0, header_dw0[9:0]};
    total = 12'd2 + (header_dw0[29] ? 12'd4 : 12'd3) + (header_dw0[30] ? {1'b0, length} : 12'd0)
          + (header_dw0[15] ? 12'd1 : 12'd0);
    case (lanes)
      6'd8: return row_t'((total + 12'd7) >> 3);
      6'd16: return row_t'((total + 12'd15) >> 4);
      default: return row_t'((total + 12'd31) >> 5);
    endcase
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Framing: sequence DW ahead of DW 0, LCRC slot after the last DW
  logic in_tlp_q;
  logic extra_q;
  logic extra_has_dw_q;
  logic [31:0] carry_dw_q;
  logic extra_bad_q;
  seq_t extra_seq_q;
  row_t extra_reserved_q;
  row_t tlp_reserved_q;
  row_t need_rows;
  logic start_allowed;
  logic accept;
  beat_t frame_d;
  beat_t frame_q;

  assign need_rows = rows_needed(egress_link_data[31:0], lane_dw);
  assign start_allowed = dl_active & !block_new & (replay_state_q == REPLAY_IDLE)
                       & (rows_free_q >= need_rows);
  assign link_egress_ready = advance & !extra_q & dl_active & (in_tlp_q | start_allowed);
  assign accept = egress_link_valid & link_egress_ready;

  always_comb begin
    logic [DW-1:0][31:0] shifted;
    frame_d = '0;
    for (int i = 0; i < DW; i++) begin
      shifted[i] = (i == 0) ? carry_dw_q : egress_link_data[32*(i-1)+:32];
      if (i >= int'(lane_dw)) shifted[i] = 32'd0;
    end
    if (extra_q) begin
      frame_d.valid = 1'b1;
      frame_d.data[0] = extra_has_dw_q ? carry_dw_q : 32'd0;
      frame_d.last = 1'b1;
      frame_d.lcrc_pos = extra_has_dw_q ? DW_INDEX_W'(1) : '0;
      frame_d.bad = extra_bad_q;
      frame_d.seq = extra_seq_q;
      frame_d.reserved = extra_reserved_q;
    end else if (accept) begin
      frame_d.valid = 1'b1;
      frame_d.data  = shifted;
      frame_d.first = egress_link_start & !in_tlp_q;
      if (frame_d.first) frame_d.data[0] = {20'd0, assign_seq_q};
      frame_d.seq = assign_seq_q;
      frame_d.reserved = frame_d.first ? need_rows : tlp_reserved_q;
      frame_d.bad = egress_link_bad_end;
      if (egress_link_end && 7'(egress_link_end_dw) + 7'd3 <= 7'(lane_dw)) begin
        frame_d.last = 1'b1;
        frame_d.lcrc_pos = egress_link_end_dw + DW_INDEX_W'(2);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_tlp_q <= 1'b0;
      extra_q <= 1'b0;
      extra_has_dw_q <= 1'b0;
      extra_bad_q <= 1'b0;
      assign_seq_q <= '0;
      frame_q <= '0;
    end else if (!dl_active) begin
      in_tlp_q <= 1'b0;
      extra_q <= 1'b0;
      extra_has_dw_q <= 1'b0;
      extra_bad_q <= 1'b0;
      assign_seq_q <= '0;
      frame_q <= '0;
    end else if (advance) begin
      frame_q <= frame_d;
      if (extra_q) begin
        extra_q <= 1'b0;
        if (!extra_bad_q) assign_seq_q <= assign_seq_q + 1'b1;
      end else if (accept) begin
        in_tlp_q <= !egress_link_end;
        if (egress_link_end) begin
          if (frame_d.last) begin
            if (!egress_link_bad_end) assign_seq_q <= assign_seq_q + 1'b1;
          end else begin
            extra_q <= 1'b1;
            extra_has_dw_q <= (7'(egress_link_end_dw) + 7'd1 == 7'(lane_dw));
            extra_bad_q <= egress_link_bad_end;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance & accept) begin
      for (int i = 0; i < DW; i++) begin
        if (i == int'(lane_dw) - 1) carry_dw_q <= egress_link_data[32*i+:32];
      end
      if (egress_link_start & !in_tlp_q) tlp_reserved_q <= need_rows;
      extra_seq_q <= assign_seq_q;
      extra_reserved_q <= (egress_link_start & !in_tlp_q) ? need_rows : tlp_reserved_q;
    end
  end

  // CRC stage: fold the beat into the running state
  logic [31:0] crc_state_q;
  beat_t crc_q;
  logic [31:0] crc_result_q;
  logic [4:0] back_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_q <= '0;
      crc_state_q <= '0;
      crc_result_q <= '0;
      back_q <= '0;
    end else if (!dl_active) begin
      crc_q <= '0;
    end else if (advance) begin
      logic [31:0] folded;
      logic [31:0] entering;
      crc_matrix_t carry_matrix;
      case (lane_dw)
        6'd8: carry_matrix = CARRY_X4;
        6'd16: carry_matrix = CARRY_X8;
        default: carry_matrix = CARRY_X16;
      endcase
      crc_q <= frame_q;
      if (frame_q.valid) begin
        entering = frame_q.first ? FIRST_SEED : matrix_apply(carry_matrix, crc_state_q);
        folded   = entering;
        for (int i = 0; i < DW; i++) begin
          if (!frame_q.last || i < int'(frame_q.lcrc_pos)) begin
            folded = folded ^ matrix_apply(DW_MATRIX[i], frame_q.data[i]);
          end
        end
        // An LCRC slot at DW 0 has nothing before it in this beat
        if (frame_q.last && frame_q.lcrc_pos == '0) begin
          crc_result_q <= crc_state_q;
          back_q <= 5'(7'(DW) - 7'(lane_dw));
        end else begin
          crc_result_q <= folded;
          back_q <= 5'(7'(DW) - 7'(frame_q.lcrc_pos));
        end
        crc_state_q <= folded;
      end
    end
  end

  // Step back over the zero DWs after the LCRC slot, in two stages
  beat_t back_stage_q;
  logic [31:0] back_result_q;
  logic [1:0] back_rest_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      back_stage_q  <= '0;
      back_result_q <= '0;
      back_rest_q   <= '0;
    end else if (!dl_active) begin
      back_stage_q <= '0;
    end else if (advance) begin
      logic [31:0] state;
      state = crc_result_q;
      if (back_q[0]) state = matrix_apply(BACK_1, state);
      if (back_q[1]) state = matrix_apply(BACK_2, state);
      if (back_q[2]) state = matrix_apply(BACK_4, state);
      back_stage_q  <= crc_q;
      back_result_q <= state;
      back_rest_q   <= back_q[4:3];
    end
  end

  // Write stage: insert the LCRC, write the replay row, hand the beat on
  beat_t write_d;
  always_comb begin
    logic [31:0] state;
    logic [31:0] lcrc;
    state = back_result_q;
    if (back_rest_q[0]) state = matrix_apply(BACK_8, state);
    if (back_rest_q[1]) state = matrix_apply(BACK_16, state);
    lcrc = lcrc_value(state);
    write_d = back_stage_q;
    if (back_stage_q.last) begin
      for (int i = 0; i < DW; i++) begin
        if (i == int'(back_stage_q.lcrc_pos)) write_d.data[i] = back_stage_q.bad ? ~lcrc : lcrc;
      end
    end
  end

  logic write_new;
  assign write_new = advance & back_stage_q.valid & dl_active;

  // Replay reads, one row per cycle while the pipeline moves
  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    logic [DW_INDEX_W-1:0] lcrc_pos;
  } read_meta_t;

  read_meta_t read_q;
  row_t replay_row_q;
  seq_t replay_seq_q;
  logic replay_first_q;
  logic replay_again_q;
  logic read_now;

  assign read_now = advance & (replay_state_q == REPLAY_READ) & dl_active;

  // Replay memory requests, the port's quads side by side
  always_comb begin
    for (int q = 0; q < QUADS; q++) begin
      link_replay_mem_req[q].enable = (write_new | read_now) & (q * QUAD_DW < int'(lane_dw));
      link_replay_mem_req[q].write = write_new;
      link_replay_mem_req[q].addr = write_new ? tail_q[REPLAY_ADDR_W-1:0]
                                              : replay_row_q[REPLAY_ADDR_W-1:0];
      link_replay_mem_req[q].data = write_d.data[q*QUAD_DW+:QUAD_DW];
    end
  end

  // Beat toward the packer queue, from the replay read or the write stage
  // The sequence and reservation fields are not needed past the write stage.
  /* verilator lint_off UNUSEDSIGNAL */
  beat_t beat;
  /* verilator lint_on UNUSEDSIGNAL */
  always_comb begin
    beat = write_d;
    if (read_q.valid) begin
      beat = '0;
      beat.valid = 1'b1;
      for (int q = 0; q < QUADS; q++) beat.data[q*QUAD_DW+:QUAD_DW] = replay_link_mem_rdata[q];
      beat.first = read_q.first;
      beat.last = read_q.last;
      beat.lcrc_pos = read_q.lcrc_pos;
    end
  end

  assign tx_beat_valid = advance & beat.valid & dl_active;
  assign tx_beat_data  = beat.data;
  assign tx_beat_first = beat.first;
  assign tx_beat_last  = beat.last;
  assign tx_beat_end   = beat.lcrc_pos;
  assign tx_beat_bad   = beat.bad;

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
  assign purge_head = end_row_q[ack_seq[TABLE_W-1:0]] + 1'b1;
  assign nak_replay = ack_in_window & rx_dllp_nak_seen & (ack_distance != outstanding);
  assign tx_dl_protocol = rx_dllp_acknak_valid & !ack_in_window & dl_active;

  // REPLAY_TIMER and REPLAY_NUM
  logic [15:0] replay_timer_q;
  logic [1:0] replay_num_q;
  logic timer_expired;
  logic replay_start;
  logic pipeline_empty;

  assign timer_expired = (replay_timer_q >= replay_timer_limit) & (outstanding != '0)
                       & (replay_state_q == REPLAY_IDLE);
  assign replay_start = (replay_state_q == REPLAY_IDLE) & (timer_expired | nak_replay);
  assign pipeline_empty = !in_tlp_q & !extra_q & !frame_q.valid & !crc_q.valid & !back_stage_q.valid;

  // Next replay position at a TLP boundary: skip TLPs purged meanwhile
  seq_t replay_next_seq;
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
      tlp_start_row_q <= '0;
      rows_free_q <= ROW_W'(REPLAY_ROWS);
      read_q <= '0;
      replay_row_q <= '0;
      replay_seq_q <= '0;
      replay_first_q <= 1'b0;
      replay_again_q <= 1'b0;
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
      tlp_start_row_q <= '0;
      rows_free_q <= ROW_W'(REPLAY_ROWS);
      read_q <= '0;
      replay_again_q <= 1'b0;
      replay_timer_q <= '0;
      replay_num_q <= '0;
      link_phy_retrain_req <= 1'b0;
      tx_replay_timeout <= 1'b0;
      tx_replay_rollover <= 1'b0;
    end else begin
      logic [ROW_W-1:0] rows_free;
      rows_free = rows_free_q;
      link_phy_retrain_req <= 1'b0;
      tx_replay_timeout <= timer_expired;
      tx_replay_rollover <= 1'b0;

      // Reserve rows for a TLP accepted from the egress
      if (advance & accept & egress_link_start & !in_tlp_q) rows_free = rows_free - need_rows;

      // Write a new beat, commit the TLP at its end
      if (write_new) begin
        if (back_stage_q.first) tlp_start_row_q <= tail_q;
        if (back_stage_q.last) begin
          if (back_stage_q.bad) begin
            tail_q <= back_stage_q.first ? tail_q : tlp_start_row_q;
            rows_free = rows_free + back_stage_q.reserved;
          end else begin
            row_t used;
            used = tail_q + 1'b1 - (back_stage_q.first ? tail_q : tlp_start_row_q);
            tail_q <= tail_q + 1'b1;
            rows_free = rows_free + back_stage_q.reserved - used;
            end_row_q[back_stage_q.seq[TABLE_W-1:0]] <= tail_q;
            end_pos_q[back_stage_q.seq[TABLE_W-1:0]] <= back_stage_q.lcrc_pos;
            next_transmit_seq_q <= back_stage_q.seq + 1'b1;
          end
        end else begin
          tail_q <= tail_q + 1'b1;
        end
      end

      // Purge on Ack or Nak
      if (purge) begin
        acked_seq_q <= ack_seq;
        head_q <= purge_head;
        rows_free = rows_free + (purge_head - head_q);
      end
      rows_free_q <= rows_free;

      // REPLAY_TIMER runs while TLPs wait for an Ack and no replay is under way
      if (purge | replay_start | (outstanding == '0) | (replay_state_q != REPLAY_IDLE)) begin
        replay_timer_q <= '0;
      end else begin
        replay_timer_q <= replay_timer_q + 1'b1;
      end

      // REPLAY_NUM counts replays since the last purge, rolling over retrains the link
      if (replay_start) begin
        if (replay_num_q == 2'd3) begin
          link_phy_retrain_req <= 1'b1;
          tx_replay_rollover   <= 1'b1;
        end
        replay_num_q <= (purge ? 2'd0 : replay_num_q) + 2'd1;
      end else if (purge) begin
        replay_num_q <= '0;
      end

      if (advance) read_q <= '0;

      case (replay_state_q)
        REPLAY_IDLE: begin
          if (replay_start) replay_state_q <= REPLAY_DRAIN;
        end
        REPLAY_DRAIN: begin
          if (pipeline_empty) begin
            if (outstanding == '0 || (purge && ack_distance == outstanding)) begin
              replay_state_q <= REPLAY_IDLE;
            end else begin
              replay_state_q <= REPLAY_READ;
              replay_row_q   <= purge ? purge_head : head_q;
              replay_seq_q   <= (purge ? ack_seq : acked_seq_q) + 1'b1;
              replay_first_q <= 1'b1;
              replay_again_q <= 1'b0;
            end
          end
        end
        REPLAY_READ: begin
          if (rx_dllp_acknak_valid & rx_dllp_nak_seen & ack_in_window) replay_again_q <= 1'b1;
          if (read_now) begin
            logic last_row;
            last_row = (replay_row_q == end_row_q[replay_seq_q[TABLE_W-1:0]]);
            read_q.valid <= 1'b1;
            read_q.first <= replay_first_q;
            read_q.last <= last_row;
            read_q.lcrc_pos <= end_pos_q[replay_seq_q[TABLE_W-1:0]];
            replay_row_q <= replay_row_q + 1'b1;
            replay_first_q <= last_row;
            if (last_row) begin
              if ((replay_again_q | !replay_done & replay_skip) & (outstanding != '0)) begin
                replay_row_q   <= head_q;
                replay_seq_q   <= acked_seq_q + 1'b1;
                replay_again_q <= 1'b0;
              end else if (replay_done) begin
                replay_state_q <= REPLAY_IDLE;
              end else begin
                replay_seq_q <= replay_next_seq;
              end
            end
          end
        end
        default: replay_state_q <= REPLAY_IDLE;
      endcase
    end
  end

  assign tx_all_acked = (outstanding == '0) & pipeline_empty & pack_empty
                      & (replay_state_q == REPLAY_IDLE);

endmodule
