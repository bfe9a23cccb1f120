// shared widths, fields, codes and limits of enna-ec
// included inside module bodies, so every name is a localparam

// version
localparam [31:0] EN_VERSION = 32'h0001_0002;

// job and queue space
localparam integer EN_JOBS     = 16;
localparam integer EN_JOB_W    = 4;
localparam integer EN_QUEUES   = 64;
localparam integer EN_QUEUE_W  = 6;
localparam integer EN_POLICIES = 64;
localparam integer EN_POLICY_W = 6;
localparam integer EN_POOLS    = 16;
localparam integer EN_POOL_W   = 4;
localparam integer EN_PROFILES = 8;
localparam integer EN_PROF_W   = 3;
localparam integer EN_TIERS    = 4;
localparam integer EN_TIER_W   = 2;
localparam integer EN_ENGINES  = 4;
localparam integer EN_ENG_W    = 2;

// code limits
localparam integer EN_K_MAX    = 16;
localparam integer EN_M_MAX    = 4;
localparam integer EN_SHARDS   = 20;
localparam integer EN_K_W      = 5;
localparam integer EN_M_W      = 3;
localparam integer EN_SHARD_W  = 5;

// blocks and stripes
localparam integer EN_BLOCK_BYTES = 65536;
localparam integer EN_BLOCK_W     = 17;
localparam integer EN_TAG_W       = 3;
localparam integer EN_TAGS        = 8;
localparam integer EN_HDR_BYTES   = 8;
localparam integer EN_UNIT_W      = 2;
localparam [1:0]   EN_UNIT_4K     = 2'd0;
localparam [1:0]   EN_UNIT_8K     = 2'd1;
localparam [1:0]   EN_UNIT_16K    = 2'd2;
localparam integer EN_LEN_W       = 32;

// datapath widths
localparam integer EN_ADDR_W   = 64;
localparam integer EN_AXI_DW   = 512;
localparam integer EN_AXI_SW   = 64;
localparam integer EN_AXI_IDW  = 4;
localparam integer EN_STRM_DW  = 256;
localparam integer EN_STRM_BW  = 6;
localparam integer EN_BEAT_BW  = 7;
localparam integer EN_REG_AW   = 16;
localparam integer EN_REG_DW   = 32;

// axi response codes
localparam [1:0] EN_RESP_OKAY   = 2'b00;
localparam [1:0] EN_RESP_EXOKAY = 2'b01;
localparam [1:0] EN_RESP_SLVERR = 2'b10;
localparam [1:0] EN_RESP_DECERR = 2'b11;

// opcodes
localparam [7:0] EN_OP_PUT     = 8'h01;
localparam [7:0] EN_OP_GET     = 8'h02;
localparam [7:0] EN_OP_MIGRATE = 8'h03;
localparam [7:0] EN_OP_SCRUB   = 8'h04;

// completion status
localparam [7:0] EN_ST_OK            = 8'h00;
localparam [7:0] EN_ST_INVALID       = 8'h01;
localparam [7:0] EN_ST_TOO_LARGE     = 8'h02;
localparam [7:0] EN_ST_NO_BUFFER     = 8'h03;
localparam [7:0] EN_ST_POOL_ERROR    = 8'h04;
localparam [7:0] EN_ST_DMA_ERROR     = 8'h05;
localparam [7:0] EN_ST_UNRECOVERABLE = 8'h06;
localparam [7:0] EN_ST_DATA_CORRUPT  = 8'h07;
localparam [7:0] EN_ST_UNCHANGED     = 8'h08;
localparam [7:0] EN_ST_SINGULAR      = 8'h09;

// ring entry sizes in bytes
localparam integer EN_SQE_BYTES  = 64;
localparam integer EN_CQE_BYTES  = 32;
localparam integer EN_REC_BYTES  = 320;
localparam integer EN_SGLE_BYTES = 16;
localparam integer EN_FRE_BYTES  = 8;
localparam integer EN_SCRE_BYTES = 16;

// sq entry fields (bit offsets in the 512-bit entry)
localparam integer EN_SQE_OPCODE   = 0;
localparam integer EN_SQE_POLICY   = 8;
localparam integer EN_SQE_CMDID    = 16;
localparam integer EN_SQE_ERASE    = 32;
localparam integer EN_SQE_LEN      = 64;
localparam integer EN_SQE_CTIME    = 128;
localparam integer EN_SQE_SGL      = 192;
localparam integer EN_SQE_SGLCNT   = 256;
localparam integer EN_SQE_REC      = 320;
localparam integer EN_SQE_AUX      = 384;
localparam integer EN_SQE_AUXLEN   = 448;

// cq entry fields (bit offsets in the 256-bit entry)
localparam integer EN_CQE_CMDID    = 0;
localparam integer EN_CQE_STATUS   = 16;
localparam integer EN_CQE_PHASE    = 24;
localparam integer EN_CQE_SQIDX    = 32;
localparam integer EN_CQE_QUEUE    = 48;
localparam integer EN_CQE_TIER     = 64;
localparam integer EN_CQE_PROFILE  = 72;
localparam integer EN_CQE_UNIT     = 80;
localparam integer EN_CQE_POOL     = 88;
localparam integer EN_CQE_CLEN     = 96;
localparam integer EN_CQE_RESULT   = 128;
localparam integer EN_CQE_LEN      = 192;

// placement record fields (bit offsets in the 2560-bit record)
localparam integer EN_REC_VERSION  = 0;
localparam integer EN_REC_PROFILE  = 8;
localparam integer EN_REC_K        = 16;
localparam integer EN_REC_M        = 24;
localparam integer EN_REC_TIER     = 32;
localparam integer EN_REC_POOL     = 40;
localparam integer EN_REC_UNIT     = 48;
localparam integer EN_REC_POLICY   = 56;
localparam integer EN_REC_LEN      = 64;
localparam integer EN_REC_CLEN     = 128;
localparam integer EN_REC_CTIME    = 192;
localparam integer EN_REC_HANDLE   = 512;
localparam integer EN_REC_CRC      = 1792;
localparam integer EN_REC_FORMAT   = 256;
localparam integer EN_REC_L        = 264;
localparam [7:0]   EN_REC_VER_1    = 8'h01;

// block header fields (bit offsets in the 64-bit header)
localparam integer EN_BHDR_SLEN    = 0;
localparam integer EN_BHDR_SLEN_W  = 17;
localparam integer EN_BHDR_ARC     = 30;
localparam integer EN_BHDR_RAW     = 31;
localparam integer EN_BHDR_CRC     = 32;

// register map, global page
localparam [15:0] EN_R_VERSION    = 16'h0000;
localparam [15:0] EN_R_CTRL       = 16'h0004;
localparam [15:0] EN_R_STATUS     = 16'h0008;
localparam [15:0] EN_R_JOBS       = 16'h000C;
localparam [15:0] EN_R_CLK_LO     = 16'h0010;
localparam [15:0] EN_R_CLK_HI     = 16'h0014;
localparam [15:0] EN_R_CLK_INC    = 16'h0018;
localparam [15:0] EN_R_ARC_BUSY   = 16'h001C;

// register map, queue pages (base + queue * 0x40)
localparam [15:0] EN_R_Q_BASE     = 16'h1000;
localparam integer EN_R_Q_SHIFT   = 6;
localparam [5:0]  EN_RQ_SQ_LO     = 6'h00;
localparam [5:0]  EN_RQ_SQ_HI     = 6'h04;
localparam [5:0]  EN_RQ_CQ_LO     = 6'h08;
localparam [5:0]  EN_RQ_CQ_HI     = 6'h0C;
localparam [5:0]  EN_RQ_SIZE      = 6'h10;
localparam [5:0]  EN_RQ_CTRL      = 6'h14;
localparam [5:0]  EN_RQ_SQ_TAIL   = 6'h18;
localparam [5:0]  EN_RQ_SQ_HEAD   = 6'h1C;
localparam [5:0]  EN_RQ_CQ_HEAD   = 6'h20;
localparam [5:0]  EN_RQ_CQ_TAIL   = 6'h24;
localparam [5:0]  EN_RQ_MSI_LO    = 6'h28;
localparam [5:0]  EN_RQ_MSI_HI    = 6'h2C;
localparam [5:0]  EN_RQ_MSI_DATA  = 6'h30;
localparam [5:0]  EN_RQ_COAL      = 6'h34;
localparam [5:0]  EN_RQ_STATUS    = 6'h38;

// register map, policy pages (base + policy * 0x40)
localparam [15:0] EN_R_P_BASE     = 16'h2000;
localparam integer EN_R_P_SHIFT   = 6;
localparam [5:0]  EN_RP_THRESH    = 6'h00;
localparam [5:0]  EN_RP_TIER      = 6'h20;
localparam [5:0]  EN_RP_SMALL     = 6'h30;
localparam [5:0]  EN_RP_REPL      = 6'h34;
localparam [5:0]  EN_RP_CTRL      = 6'h38;

// register map, pool pages (base + pool * 0x40)
localparam [15:0] EN_R_F_BASE     = 16'h3000;
localparam integer EN_R_F_SHIFT   = 6;
localparam [5:0]  EN_RF_RING_LO   = 6'h00;
localparam [5:0]  EN_RF_RING_HI   = 6'h04;
localparam [5:0]  EN_RF_SIZE      = 6'h08;
localparam [5:0]  EN_RF_PROD      = 6'h0C;
localparam [5:0]  EN_RF_CONS      = 6'h10;
localparam [5:0]  EN_RF_BUFSIZE   = 6'h14;
localparam [5:0]  EN_RF_STATUS    = 6'h18;
localparam [5:0]  EN_RF_CTRL      = 6'h1C;

// register map, coefficient profile pages (base + profile * 0x100)
localparam [15:0] EN_R_C_BASE     = 16'h4000;
localparam integer EN_R_C_SHIFT   = 8;
localparam [7:0]  EN_RC_CFG       = 8'h00;
localparam [7:0]  EN_RC_MATRIX    = 8'h40;

// register regions owned outside en_host
localparam [15:0] EN_R_TIER_LO    = 16'h2000;
localparam [15:0] EN_R_TIER_HI    = 16'h33FF;
localparam [15:0] EN_R_RS_LO      = 16'h4000;
localparam [15:0] EN_R_RS_HI      = 16'h47FF;

// axi ids, one per client stream
localparam [3:0] EN_ID_HOST   = 4'd0;
localparam [3:0] EN_ID_TIER   = 4'd1;
localparam [3:0] EN_ID_SGL    = 4'd2;
localparam [3:0] EN_ID_SRC0   = 4'd3;
localparam [3:0] EN_ID_SHARD  = 4'd1;
localparam [3:0] EN_ID_PARITY = 4'd2;

// axi ids of the read path
localparam [3:0] EN_ID_GREC   = 4'd7;
localparam [3:0] EN_ID_GVER   = 4'd8;
localparam [3:0] EN_ID_GPHA   = 4'd9;
localparam [3:0] EN_ID_GPHB   = 4'd10;
localparam [3:0] EN_ID_GSGL   = 4'd11;
localparam [3:0] EN_ID_GDST   = 4'd3;
localparam [3:0] EN_ID_GRPT   = 4'd4;

// dma clients
localparam integer EN_RD_CLIENTS = 6;
localparam integer EN_RC_HOST    = 0;
localparam integer EN_RC_TIER    = 1;
localparam integer EN_RC_SRC0    = 2;
localparam integer EN_WR_CLIENTS = 3;
localparam integer EN_WC_HOST    = 0;
localparam integer EN_WC_SHARD   = 1;
localparam integer EN_WC_PARITY  = 2;
localparam integer EN_RC_GREC    = 6;
localparam integer EN_RC_GVER    = 7;
localparam integer EN_RC_GPHA    = 8;
localparam integer EN_RC_GPHB    = 9;
localparam integer EN_RD_CLIENTS_ALL = 10;
localparam integer EN_SGL_PORTS  = 2;
localparam integer EN_SP_SRC     = 0;
localparam integer EN_SP_DST     = 1;
localparam integer EN_WC_GDST    = 3;
localparam integer EN_WC_GRPT    = 4;
localparam integer EN_WR_CLIENTS_ALL = 5;
localparam integer EN_RD_LEN_W   = 24;
localparam integer EN_WR_LEN_W   = 13;

// axi limits
localparam integer EN_BURST_MAX  = 16;
localparam integer EN_RD_OUTST   = 64;
localparam integer EN_WR_OUTST   = 64;

// pool store
localparam integer EN_STORE_DEPTH = 64;
localparam integer EN_RETURN_DEPTH = 320;

// decompressor
localparam integer EN_LZD_ENGINES = 2;
localparam integer EN_LZD_ERR_W   = 3;
localparam [2:0]   EN_LZD_OK           = 3'd0;
localparam [2:0]   EN_LZD_OFFSET_ZERO  = 3'd1;
localparam [2:0]   EN_LZD_OFFSET_FAR   = 3'd2;
localparam [2:0]   EN_LZD_INPUT_SHORT  = 3'd3;
localparam [2:0]   EN_LZD_OUTPUT_LONG  = 3'd4;
localparam [2:0]   EN_LZD_OUTPUT_SHORT = 3'd5;

// archive format
localparam integer EN_TIER_FMT_BIT    = 12;
localparam integer EN_ARC_STREAMS     = 12;
localparam integer EN_ARC_LIT_STREAMS = 8;
localparam integer EN_ARC_SEQ_STREAMS = 4;
localparam integer EN_ARC_MAXLEN      = 11;
localparam integer EN_ARC_DESC_BYTES  = 296;
localparam integer EN_ARC_MARGIN      = 512;
localparam integer EN_ARC_D_FORM      = 0;
localparam integer EN_ARC_D_SRCLEN    = 1;
localparam integer EN_ARC_D_CRC       = 4;
localparam integer EN_ARC_D_LIT       = 8;
localparam integer EN_ARC_D_SEQ       = 11;
localparam integer EN_ARC_D_ZERO      = 14;
localparam integer EN_ARC_D_SLEN      = 16;
localparam integer EN_ARC_D_LITCODE   = 40;
localparam integer EN_ARC_D_SEQCODE   = 168;
localparam integer EN_HFD_REJ_W       = 4;
localparam [3:0]   EN_HFD_REJ_NONE       = 4'd0;
localparam [3:0]   EN_HFD_REJ_RESERVED   = 4'd1;
localparam [3:0]   EN_HFD_REJ_SOURCE     = 4'd2;
localparam [3:0]   EN_HFD_REJ_LENGTHS    = 4'd3;
localparam [3:0]   EN_HFD_REJ_OVERSUB    = 4'd4;
localparam [3:0]   EN_HFD_REJ_INCOMPLETE = 4'd5;
localparam [3:0]   EN_HFD_REJ_STORED     = 4'd6;
localparam [3:0]   EN_HFD_REJ_SHORT      = 4'd7;
localparam [3:0]   EN_HFD_REJ_LEFTOVER   = 4'd8;
localparam [3:0]   EN_HFD_REJ_PARSE      = 4'd9;
localparam [3:0]   EN_HFD_REJ_CRC        = 4'd10;

// rebuild and check
localparam [8:0]   EN_GF_POLY     = 9'h11D;
localparam integer EN_GJ_CACHE    = 4;
