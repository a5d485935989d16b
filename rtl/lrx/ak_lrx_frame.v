// Link receiver framing and CRC
module ak_lrx_frame (
    ak_clk,
    ak_rst_n,
    ak_enable,
    ak_valid_s3,
    ak_pair_s3,
    ak_found_s3,
    ak_offset_s3,
    ak_write_s5,
    ak_commit_s5,
    ak_drop_s5,
    ak_start_s5,
    ak_cause_s5,
    ak_word_s5,
    ak_locked,
    ak_frame_evt,
    ak_crc_evt,
    ak_align_evt,
    ak_long_evt
);
  // Waive the shared localparams that this module does not use
  // verilator lint_off UNUSEDPARAM
  `include "ak_pdc_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer PAIR_W = 2 * AK_WORD_W;
  localparam integer OFFSET_W = 5;
  localparam integer CAUSE_W = AK_RXERR_LONG + 1;
  localparam integer COUNT_W = 6;
  localparam [31:0] BODY_MAX = AK_FRAME_BODY_MAX;
  localparam [COUNT_W-1:0] BODY_LAST = BODY_MAX[COUNT_W-1:0];
  localparam integer CRC_W = 16;

  // Receiver states
  localparam [1:0] ST_HUNT = 2'd0;
  localparam [1:0] ST_CHECK = 2'd1;
  localparam [1:0] ST_GAP = 2'd2;
  localparam [1:0] ST_FRAME = 2'd3;

  input wire ak_clk;
  input wire ak_rst_n;
  input wire ak_enable;
  input wire ak_valid_s3;
  input wire [PAIR_W-1:0] ak_pair_s3;
  input wire ak_found_s3;
  input wire [OFFSET_W-1:0] ak_offset_s3;
  output reg ak_write_s5;
  output reg ak_commit_s5;
  output reg ak_drop_s5;
  output reg ak_start_s5;
  output reg [CAUSE_W-1:0] ak_cause_s5;
  output reg [AK_WORD_W-1:0] ak_word_s5;
  output wire ak_locked;
  output reg ak_frame_evt;
  output reg ak_crc_evt;
  output reg ak_align_evt;
  output reg ak_long_evt;

  reg valid_s4;
  reg found_s4;
  reg [OFFSET_W-1:0] offset_s4;
  reg [AK_WORD_W-1:0] word_s4;
  reg [1:0] state_q;
  reg [OFFSET_W-1:0] offset_q;
  reg [CRC_W-1:0] crc_q;
  reg [COUNT_W-1:0] count_q;
  reg crc_bad_q;

  reg [1:0] state_next;
  reg [OFFSET_W-1:0] offset_next;
  reg [CRC_W-1:0] crc_next;
  reg [COUNT_W-1:0] count_next;
  reg crc_bad_next;
  reg take_found;
  reg write;
  reg commit;
  reg drop;
  reg start;
  reg [CAUSE_W-1:0] cause;
  reg frame_evt;
  reg crc_evt;
  reg align_evt;
  reg long_evt;

  wire [OFFSET_W-1:0] shift_offset;
  wire [31:0] shift_index;
  wire [CRC_W-1:0] crc_sync;
  wire [CRC_W-1:0] crc_body;
  wire [CRC_W-1:0] crc_mark;
  wire is_sync;
  wire is_idle;
  wire is_marker;
  wire crc_good;
  wire slip_found;

  // Classify the aligned word
  assign is_sync   = word_s4 == AK_WORD_SYNC;
  assign is_idle   = word_s4 == AK_WORD_IDLE;
  assign is_marker = word_s4[AK_WORD_W-1-:AK_KIND_W] == AK_KIND_MARK;
  assign ak_locked = state_q == ST_GAP || state_q == ST_FRAME;

  // CRC of the sync word, of a body word and of the marker's upper half
  ak_crc16 #(
      .DATA_W(AK_WORD_W)
  ) u_crc_sync (
      .ak_crc     (AK_CRC16_INIT),
      .ak_data    (AK_WORD_SYNC),
      .ak_crc_next(crc_sync)
  );

  ak_crc16 #(
      .DATA_W(AK_WORD_W)
  ) u_crc_body (
      .ak_crc     (crc_q),
      .ak_data    (word_s4),
      .ak_crc_next(crc_body)
  );

  ak_crc16 #(
      .DATA_W(AK_WORD_W - CRC_W)
  ) u_crc_mark (
      .ak_crc     (crc_q),
      .ak_data    (word_s4[AK_WORD_W-1:CRC_W]),
      .ak_crc_next(crc_mark)
  );

  assign crc_good   = crc_mark == word_s4[AK_MARK_CRC_LSB+:CRC_W];

  // Catch a sync word away from the locked offset
  assign slip_found = found_s4 && offset_s4 != offset_q && !is_sync;

  // Step the receiver state
  always @* begin
    state_next   = state_q;
    offset_next  = offset_q;
    crc_next     = crc_q;
    count_next   = count_q;
    crc_bad_next = crc_bad_q;
    take_found   = 1'b0;
    write        = 1'b0;
    commit       = 1'b0;
    drop         = 1'b0;
    start        = 1'b0;
    cause        = {CAUSE_W{1'b0}};
    frame_evt    = 1'b0;
    crc_evt      = 1'b0;
    align_evt    = 1'b0;
    long_evt     = 1'b0;

    if (valid_s4) begin
      case (state_q)
        ST_HUNT: take_found = found_s4;

        ST_GAP: begin
          if (is_sync) begin
            start      = 1'b1;
            state_next = ST_FRAME;
          end else if (!is_idle || slip_found) begin
            // Search the offending pair too, so a slip just ahead of a sync word costs no frame
            cause[AK_RXERR_ALIGN] = 1'b1;
            align_evt             = 1'b1;
            state_next            = ST_HUNT;
            take_found            = found_s4;
          end
        end

        default: begin
          if (slip_found) begin
            drop       = 1'b1;
            take_found = 1'b1;
            if (state_q == ST_FRAME) begin
              cause[AK_RXERR_ALIGN] = 1'b1;
              align_evt             = 1'b1;
            end
          end else if (is_sync) begin
            drop  = 1'b1;
            start = 1'b1;
            if (state_q == ST_FRAME) begin
              cause[AK_RXERR_CRC] = 1'b1;
              crc_evt             = 1'b1;
              crc_bad_next        = 1'b1;
              if (crc_bad_q) begin
                cause[AK_RXERR_ALIGN] = 1'b1;
                align_evt             = 1'b1;
                state_next            = ST_CHECK;
              end
            end
          end else if (is_marker) begin
            if (crc_good) begin
              write        = 1'b1;
              commit       = 1'b1;
              frame_evt    = 1'b1;
              crc_bad_next = 1'b0;
              state_next   = ST_GAP;
            end else begin
              drop = 1'b1;
              if (state_q == ST_CHECK) begin
                state_next = ST_HUNT;
              end else begin
                cause[AK_RXERR_CRC] = 1'b1;
                crc_evt             = 1'b1;
                crc_bad_next        = 1'b1;
                state_next          = ST_GAP;
                if (crc_bad_q) begin
                  cause[AK_RXERR_ALIGN] = 1'b1;
                  align_evt             = 1'b1;
                  state_next            = ST_HUNT;
                end
              end
            end
          end else if (count_q == BODY_LAST) begin
            drop       = 1'b1;
            state_next = ST_HUNT;
            take_found = found_s4;
            if (state_q == ST_FRAME) begin
              cause[AK_RXERR_LONG]  = 1'b1;
              cause[AK_RXERR_ALIGN] = 1'b1;
              long_evt              = 1'b1;
              align_evt             = 1'b1;
            end
          end else begin
            write      = 1'b1;
            crc_next   = crc_body;
            count_next = count_q + 1'b1;
          end
        end
      endcase

      // Start a frame found by the search
      if (take_found) begin
        start       = 1'b1;
        state_next  = ST_CHECK;
        offset_next = offset_s4;
      end

      if (start) begin
        crc_next   = crc_sync;
        count_next = {COUNT_W{1'b0}};
      end
    end
  end

  // Extract the next word at the offset it will be taken at
  assign shift_offset = take_found ? offset_s4 : offset_q;
  assign shift_index  = {{(32 - OFFSET_W) {1'b0}}, shift_offset};

  // Register the state and the operations for the FIFO
  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      valid_s4     <= 1'b0;
      state_q      <= ST_HUNT;
      offset_q     <= {OFFSET_W{1'b0}};
      crc_q        <= AK_CRC16_INIT;
      count_q      <= {COUNT_W{1'b0}};
      crc_bad_q    <= 1'b0;
      ak_write_s5  <= 1'b0;
      ak_commit_s5 <= 1'b0;
      ak_drop_s5   <= 1'b0;
      ak_start_s5  <= 1'b0;
      ak_cause_s5  <= {CAUSE_W{1'b0}};
      ak_frame_evt <= 1'b0;
      ak_crc_evt   <= 1'b0;
      ak_align_evt <= 1'b0;
      ak_long_evt  <= 1'b0;
    end else if (!ak_enable) begin
      valid_s4     <= 1'b0;
      state_q      <= ST_HUNT;
      offset_q     <= {OFFSET_W{1'b0}};
      crc_q        <= AK_CRC16_INIT;
      count_q      <= {COUNT_W{1'b0}};
      crc_bad_q    <= 1'b0;
      ak_write_s5  <= 1'b0;
      ak_commit_s5 <= 1'b0;
      ak_drop_s5   <= 1'b0;
      ak_start_s5  <= 1'b0;
      ak_cause_s5  <= {CAUSE_W{1'b0}};
      ak_frame_evt <= 1'b0;
      ak_crc_evt   <= 1'b0;
      ak_align_evt <= 1'b0;
      ak_long_evt  <= 1'b0;
    end else begin
      valid_s4     <= ak_valid_s3;
      state_q      <= state_next;
      offset_q     <= offset_next;
      crc_q        <= crc_next;
      count_q      <= count_next;
      crc_bad_q    <= crc_bad_next;
      ak_write_s5  <= write;
      ak_commit_s5 <= commit;
      ak_drop_s5   <= drop;
      ak_start_s5  <= start;
      ak_cause_s5  <= cause;
      ak_frame_evt <= frame_evt;
      ak_crc_evt   <= crc_evt;
      ak_align_evt <= align_evt;
      ak_long_evt  <= long_evt;
    end
  end

  always @(posedge ak_clk) begin
    found_s4   <= ak_found_s3;
    offset_s4  <= ak_offset_s3;
    word_s4    <= ak_pair_s3[PAIR_W-1-shift_index-:AK_WORD_W];
    ak_word_s5 <= word_s4;
  end

endmodule
