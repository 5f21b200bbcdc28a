module om_dir_scrub #(
    parameter ADDR_BITS = 12,
    parameter WORD_BITS = 64
) (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire                 scrub_enable,
    input  wire [         15:0] scrub_interval,
    output wire                 scrub_req,
    output wire                 scrub_req_write,
    output wire [ADDR_BITS-1:0] scrub_req_addr,
    output wire [WORD_BITS-1:0] scrub_req_word,
    input  wire                 scrub_grant,
    output wire [ADDR_BITS-1:0] scrub_read_addr,
    input  wire                 scrub_result_valid,
    input  wire                 scrub_result_single,
    input  wire                 scrub_result_double,
    input  wire [WORD_BITS-1:0] scrub_result_word,
    input  wire                 scrub_write_seen,
    input  wire [ADDR_BITS-1:0] scrub_write_addr,
    output reg                  scrub_pass
);

  localparam COUNT_BITS = 16;

  reg  [COUNT_BITS-1:0] scrub_wait_q;
  reg  [ ADDR_BITS-1:0] scrub_scan_q;
  reg                   scrub_inflight_q;
  reg  [ ADDR_BITS-1:0] scrub_addr_q;
  reg                   scrub_dirty_q;
  reg                   scrub_wb_q;
  reg  [ WORD_BITS-1:0] scrub_word_q;

  wire                  scrub_read_due;
  wire                  scrub_read_issue;
  wire                  scrub_wb_issue;
  wire                  scrub_hit_now;
  wire                  scrub_keep;

  // one access at a time: a read, then its write-back if the word was corrected
  assign scrub_read_due = scrub_enable && (scrub_wait_q >= scrub_interval);
  assign scrub_req = scrub_wb_q ? !scrub_hit_now : (scrub_read_due && !scrub_inflight_q);
  assign scrub_req_write = scrub_wb_q;
  assign scrub_req_addr = scrub_wb_q ? scrub_addr_q : scrub_scan_q;
  assign scrub_req_word = scrub_word_q;
  assign scrub_read_addr = scrub_addr_q;

  assign scrub_read_issue = scrub_grant && !scrub_wb_q;
  assign scrub_wb_issue = scrub_grant && scrub_wb_q;

  // any other write to the word after the read makes the corrected copy stale
  assign scrub_hit_now = scrub_write_seen && (scrub_write_addr == scrub_addr_q);
  assign scrub_keep = scrub_result_single && !scrub_result_double && !scrub_dirty_q &&
                      !scrub_hit_now;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_wait_q <= {COUNT_BITS{1'b0}};
      scrub_scan_q <= {ADDR_BITS{1'b0}};
      scrub_inflight_q <= 1'b0;
      scrub_addr_q <= {ADDR_BITS{1'b0}};
      scrub_dirty_q <= 1'b0;
      scrub_wb_q <= 1'b0;
    end else begin
      if (scrub_read_issue) scrub_wait_q <= {{(COUNT_BITS - 1) {1'b0}}, 1'b1};
      else if (scrub_enable && !scrub_read_due) scrub_wait_q <= scrub_wait_q + 1'b1;

      if (scrub_read_issue) begin
        scrub_scan_q <= scrub_scan_q + 1'b1;
        scrub_addr_q <= scrub_scan_q;
        scrub_inflight_q <= 1'b1;
        scrub_dirty_q <= 1'b0;
      end else if (scrub_result_valid) begin
        scrub_inflight_q <= 1'b0;
        scrub_wb_q <= scrub_keep;
      end else if (scrub_wb_q && (scrub_wb_issue || scrub_hit_now)) begin
        scrub_wb_q <= 1'b0;
      end else if (scrub_hit_now) begin
        scrub_dirty_q <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (scrub_result_valid) scrub_word_q <= scrub_result_word;
  end

  // pass ends with the check of the last word
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) scrub_pass <= 1'b0;
    else scrub_pass <= scrub_result_valid && (&scrub_addr_q);
  end

endmodule
