module om_upd_flip #(
    parameter BUCKET_BITS = 12
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         flip_start,
    input  wire [  5:0] flip_count,
    input  wire         flip_beat,
    input  wire [255:0] flip_data,
    input  wire [  1:0] flip_resp,
    input  wire [  2:0] flip_beat_index,
    input  wire [  5:0] flip_rem,
    input  wire         flip_go,
    output wire         flip_bad,
    output wire [  7:0] flip_code,
    output wire         flip_idle,
    output wire         dir_flip_wr_valid,
    input  wire         dir_flip_wr_ready,
    output wire [ 11:0] dir_flip_wr_bucket,
    output wire [ 13:0] dir_flip_wr_d0,
    output wire [ 13:0] dir_flip_wr_d1,
    output wire         dir_flip_wr_last
);

  `include "om_defs.vh"
  `include "om_cmd.vh"

  localparam FLIP_BEATS = (OM_FLIP_MAX_ENTRIES + OM_FLIP_PER_BEAT - 1) / OM_FLIP_PER_BEAT;
  localparam FLIP_BEAT_BITS = OM_FLIP_PER_BEAT * OM_FLIP_ENTRY_BITS;
  localparam FLIP_BUF_BITS = FLIP_BEATS * FLIP_BEAT_BITS;
  localparam [1:0] AXI_RESP_DECERR = 2'b11;
  localparam [12:0] BUCKET_LIMIT = 13'd1 << BUCKET_BITS;

  reg [FLIP_BUF_BITS-1:0] buf_q;
  reg [5:0] count_q;
  reg [5:0] sent_q;
  reg sending_q;
  reg fetch_bad_q;
  reg [7:0] fetch_code_q;
  reg reserved_q;
  reg bucket_bad_q;
  reg valid_q;
  reg [OM_FLIP_ENTRY_BITS-1:0] entry_q;
  reg last_q;

  // payload checks of the beat in the decoder
  reg beat_reserved;
  reg beat_bucket_bad;
  reg [OM_FLIP_ENTRY_BITS-1:0] beat_entry;
  integer j;
  always @(*) begin
    beat_reserved   = flip_data[OM_BEAT_BITS-1:OM_FLIP_BEAT_RSVD_LSB] != 0;
    beat_bucket_bad = 1'b0;
    for (j = 0; j < OM_FLIP_PER_BEAT; j = j + 1) begin
      beat_entry = flip_data[j*OM_FLIP_ENTRY_BITS+:OM_FLIP_ENTRY_BITS];
      if (j >= flip_rem) begin
        if (beat_entry != 0) beat_reserved = 1'b1;
      end else if ({1'b0, beat_entry[OM_FLIPE_BUCKET_MSB:OM_FLIPE_BUCKET_LSB]} >= BUCKET_LIMIT) begin
        beat_bucket_bad = 1'b1;
      end
    end
  end

  wire beat_failed = flip_beat && flip_resp[1];
  wire [7:0] beat_code = flip_resp == AXI_RESP_DECERR ? OM_ERR_DECERR : OM_ERR_SLVERR;
  wire any_fetch_bad = fetch_bad_q || beat_failed;
  wire any_reserved = reserved_q || (flip_beat && beat_reserved);
  wire any_bucket_bad = bucket_bad_q || (flip_beat && beat_bucket_bad);

  // a fetch error on any beat wins over the payload checks
  assign flip_bad = any_fetch_bad || any_reserved || any_bucket_bad;
  assign flip_code = fetch_bad_q ? fetch_code_q : beat_failed ? beat_code :
      any_reserved ? OM_ERR_RESERVED : OM_ERR_BUCKET;

  wire free = !valid_q || dir_flip_wr_ready;
  wire send = sending_q && free && sent_q != count_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q      <= 6'd0;
      sent_q       <= 6'd0;
      sending_q    <= 1'b0;
      fetch_bad_q  <= 1'b0;
      fetch_code_q <= OM_ERR_NONE;
      reserved_q   <= 1'b0;
      bucket_bad_q <= 1'b0;
    end else begin
      if (flip_start) begin
        count_q      <= flip_count;
        fetch_bad_q  <= 1'b0;
        reserved_q   <= 1'b0;
        bucket_bad_q <= 1'b0;
      end else if (flip_beat) begin
        if (beat_failed && !fetch_bad_q) begin
          fetch_bad_q  <= 1'b1;
          fetch_code_q <= beat_code;
        end
        if (beat_reserved) reserved_q <= 1'b1;
        if (beat_bucket_bad) bucket_bad_q <= 1'b1;
      end

      // the entries go to the inactive bank once the flip has started, whatever stops later
      if (flip_go) begin
        sending_q <= 1'b1;
        sent_q    <= 6'd0;
      end else if (send) begin
        sent_q <= sent_q + 6'd1;
      end else if (sending_q && sent_q == count_q && free) begin
        sending_q <= 1'b0;
      end
    end
  end

  // payload, shifted out one entry per write
  always @(posedge clk) begin
    if (flip_beat)
      buf_q[flip_beat_index*FLIP_BEAT_BITS+:FLIP_BEAT_BITS] <= flip_data[FLIP_BEAT_BITS-1:0];
    else if (send) buf_q <= buf_q >> OM_FLIP_ENTRY_BITS;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
      entry_q <= {OM_FLIP_ENTRY_BITS{1'b0}};
      last_q  <= 1'b0;
    end else if (send) begin
      valid_q <= 1'b1;
      entry_q <= buf_q[OM_FLIP_ENTRY_BITS-1:0];
      last_q  <= sent_q == count_q - 6'd1;
    end else if (dir_flip_wr_ready) begin
      valid_q <= 1'b0;
    end
  end

  assign flip_idle = !sending_q && !valid_q;

  assign dir_flip_wr_valid = valid_q;
  assign dir_flip_wr_bucket = entry_q[OM_FLIPE_BUCKET_MSB:OM_FLIPE_BUCKET_LSB];
  assign dir_flip_wr_d0 = entry_q[OM_FLIPE_D0_MSB:OM_FLIPE_D0_LSB];
  assign dir_flip_wr_d1 = entry_q[OM_FLIPE_D1_MSB:OM_FLIPE_D1_LSB];
  assign dir_flip_wr_last = last_q;

endmodule
