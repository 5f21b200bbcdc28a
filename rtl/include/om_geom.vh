// full geometry
localparam OM_FULL_TILE_BITS = 4;
localparam OM_FULL_WORD_BITS = 10;
localparam OM_FULL_RECORD_BITS = 14;
localparam OM_FULL_BUCKET_BITS = 12;
localparam OM_FULL_GROUP_BITS = 12;
localparam OM_FULL_SLOT_BITS = 14;
localparam OM_FULL_ACL_WORD_BITS = 10;
localparam OM_FULL_ACL_ROW_BITS = 10;

// simulation geometry
localparam OM_SIM_TILE_BITS = 4;
localparam OM_SIM_WORD_BITS = 8;
localparam OM_SIM_RECORD_BITS = 14;
localparam OM_SIM_BUCKET_BITS = 12;
localparam OM_SIM_GROUP_BITS = 10;
localparam OM_SIM_SLOT_BITS = 12;
localparam OM_SIM_ACL_WORD_BITS = 8;
localparam OM_SIM_ACL_ROW_BITS = 7;

// place-and-route geometry
localparam OM_PNR_TILE_BITS = 1;
localparam OM_PNR_WORD_BITS = 8;
localparam OM_PNR_RECORD_BITS = 10;
localparam OM_PNR_BUCKET_BITS = 8;
localparam OM_PNR_GROUP_BITS = 8;
localparam OM_PNR_SLOT_BITS = 10;
localparam OM_PNR_ACL_WORD_BITS = 6;
localparam OM_PNR_ACL_ROW_BITS = 5;
