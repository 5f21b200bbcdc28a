module om_upd_chan (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [255:0] chan_header,
    input  wire         chan_map_load,
    input  wire         chan_rec_load,
    input  wire         chan_spt_load,
    input  wire         chan_grp_load,
    input  wire         chan_mbr_load,
    input  wire [ 12:0] chan_mbr_word,
    input  wire [ 63:0] chan_mbr_data,
    input  wire         chan_mbr_commit,
    output wire         chan_map_free,
    output wire         chan_rec_free,
    output wire         chan_spt_free,
    output wire         chan_grp_free,
    output wire         chan_mbr_free,
    output wire         chan_map_fire,
    output wire         chan_rec_fire,
    output wire         chan_spt_fire,
    output wire         chan_grp_fire,
    output wire         chan_mbr_commit_fire,
    output wire         chan_idle,
    output wire         mem_map_wr_valid,
    input  wire         mem_map_wr_ready,
    output wire [  2:0] mem_map_wr_level,
    output wire [  3:0] mem_map_wr_tile,
    output wire [  1:0] mem_map_wr_engine,
    output wire         dir_rec_wr_valid,
    input  wire         dir_rec_wr_ready,
    output wire [ 13:0] dir_rec_wr_slot,
    output wire [191:0] dir_rec_wr_data,
    output wire         spt_wr_valid,
    input  wire         spt_wr_ready,
    output wire         spt_wr_table,
    output wire [ 12:0] spt_wr_index,
    output wire [ 63:0] spt_wr_data,
    output wire         ecmp_grp_wr_valid,
    input  wire         ecmp_grp_wr_ready,
    output wire [ 11:0] ecmp_grp_wr_group,
    output wire [ 63:0] ecmp_grp_wr_data,
    output wire         ecmp_mbr_wr_valid,
    input  wire         ecmp_mbr_wr_ready,
    output wire [ 12:0] ecmp_mbr_wr_word,
    output wire [ 63:0] ecmp_mbr_wr_data,
    output wire         ecmp_mbr_wr_commit
);

  `include "om_defs.vh"
  `include "om_cmd.vh"

  localparam MEMBER_WORD_BITS = 64;
  localparam MEMBER_INDEX_BITS = OM_MEMBER_WORD_INDEX_BITS;
  localparam GROUP_ENTRY_BITS = OM_GRPW_DATA_MSB - OM_GRPW_DATA_LSB + 1;

  reg map_valid_q;
  reg [2:0] map_level_q;
  reg [3:0] map_tile_q;
  reg [1:0] map_engine_q;
  reg rec_valid_q;
  reg [13:0] rec_slot_q;
  reg [OM_REC_BITS-1:0] rec_data_q;
  reg spt_valid_q;
  reg spt_table_q;
  reg [12:0] spt_index_q;
  reg [OM_SPT_ENTRY_BITS-1:0] spt_data_q;
  reg grp_valid_q;
  reg [OM_GROUP_NUM_BITS-1:0] grp_group_q;
  reg [GROUP_ENTRY_BITS-1:0] grp_data_q;
  reg mbr_valid_q;
  reg [MEMBER_INDEX_BITS-1:0] mbr_word_q;
  reg [MEMBER_WORD_BITS-1:0] mbr_data_q;
  reg mbr_commit_q;

  // each channel holds its write until the unit takes it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_valid_q  <= 1'b0;
      map_level_q  <= 3'd0;
      map_tile_q   <= 4'd0;
      map_engine_q <= 2'd0;
      rec_valid_q  <= 1'b0;
      rec_slot_q   <= 14'd0;
      rec_data_q   <= {OM_REC_BITS{1'b0}};
      spt_valid_q  <= 1'b0;
      spt_table_q  <= 1'b0;
      spt_index_q  <= 13'd0;
      spt_data_q   <= {OM_SPT_ENTRY_BITS{1'b0}};
      grp_valid_q  <= 1'b0;
      grp_group_q  <= {OM_GROUP_NUM_BITS{1'b0}};
      grp_data_q   <= {GROUP_ENTRY_BITS{1'b0}};
      mbr_valid_q  <= 1'b0;
      mbr_word_q   <= {MEMBER_INDEX_BITS{1'b0}};
      mbr_data_q   <= {MEMBER_WORD_BITS{1'b0}};
      mbr_commit_q <= 1'b0;
    end else begin
      if (chan_map_load) begin
        map_valid_q  <= 1'b1;
        map_level_q  <= chan_header[OM_RASG_LEVEL_LSB+:OM_LEVEL_BITS];
        map_tile_q   <= chan_header[OM_RASG_TILE_MSB:OM_RASG_TILE_LSB];
        map_engine_q <= chan_header[OM_RASG_ENGINE_LSB+:OM_ENGINE_BITS];
      end else if (mem_map_wr_ready) begin
        map_valid_q <= 1'b0;
      end

      if (chan_rec_load) begin
        rec_valid_q <= 1'b1;
        rec_slot_q  <= chan_header[OM_RECW_SLOT_MSB:OM_RECW_SLOT_LSB];
        rec_data_q  <= chan_header[OM_BEAT_BITS-1:OM_RECW_DATA_LSB];
      end else if (dir_rec_wr_ready) begin
        rec_valid_q <= 1'b0;
      end

      if (chan_spt_load) begin
        spt_valid_q <= 1'b1;
        spt_table_q <= chan_header[OM_ENTW_TABLE_BIT];
        spt_index_q <= chan_header[OM_ENTW_INDEX_LSB+:OM_VDEF_INDEX_BITS];
        spt_data_q  <= chan_header[OM_ENTW_DATA_MSB:OM_ENTW_DATA_LSB];
      end else if (spt_wr_ready) begin
        spt_valid_q <= 1'b0;
      end

      if (chan_grp_load) begin
        grp_valid_q <= 1'b1;
        grp_group_q <= chan_header[OM_GRPW_GROUP_MSB:OM_GRPW_GROUP_LSB];
        grp_data_q  <= chan_header[OM_GRPW_DATA_MSB:OM_GRPW_DATA_LSB];
      end else if (ecmp_grp_wr_ready) begin
        grp_valid_q <= 1'b0;
      end

      if (chan_mbr_load) begin
        mbr_valid_q  <= 1'b1;
        mbr_word_q   <= chan_mbr_word;
        mbr_data_q   <= chan_mbr_data;
        mbr_commit_q <= chan_mbr_commit;
      end else if (ecmp_mbr_wr_ready) begin
        mbr_valid_q <= 1'b0;
      end
    end
  end

  assign chan_map_free = !map_valid_q || mem_map_wr_ready;
  assign chan_rec_free = !rec_valid_q || dir_rec_wr_ready;
  assign chan_spt_free = !spt_valid_q || spt_wr_ready;
  assign chan_grp_free = !grp_valid_q || ecmp_grp_wr_ready;
  assign chan_mbr_free = !mbr_valid_q || ecmp_mbr_wr_ready;
  assign chan_map_fire = map_valid_q && mem_map_wr_ready;
  assign chan_rec_fire = rec_valid_q && dir_rec_wr_ready;
  assign chan_spt_fire = spt_valid_q && spt_wr_ready;
  assign chan_grp_fire = grp_valid_q && ecmp_grp_wr_ready;
  assign chan_mbr_commit_fire = mbr_valid_q && mbr_commit_q && ecmp_mbr_wr_ready;
  assign chan_idle = !map_valid_q && !rec_valid_q && !spt_valid_q && !grp_valid_q && !mbr_valid_q;

  assign mem_map_wr_valid = map_valid_q;
  assign mem_map_wr_level = map_level_q;
  assign mem_map_wr_tile = map_tile_q;
  assign mem_map_wr_engine = map_engine_q;
  assign dir_rec_wr_valid = rec_valid_q;
  assign dir_rec_wr_slot = rec_slot_q;
  assign dir_rec_wr_data = rec_data_q;
  assign spt_wr_valid = spt_valid_q;
  assign spt_wr_table = spt_table_q;
  assign spt_wr_index = spt_index_q;
  assign spt_wr_data = spt_data_q;
  assign ecmp_grp_wr_valid = grp_valid_q;
  assign ecmp_grp_wr_group = grp_group_q;
  assign ecmp_grp_wr_data = grp_data_q;
  assign ecmp_mbr_wr_valid = mbr_valid_q;
  assign ecmp_mbr_wr_word = mbr_word_q;
  assign ecmp_mbr_wr_data = mbr_data_q;
  assign ecmp_mbr_wr_commit = mbr_commit_q;

endmodule
