package dlp_pkg;

  // datapath sizes
  localparam int unsigned LANES = 384;
  localparam int unsigned Z_W = 9;
  localparam int unsigned SEGMENTS_MAX = 8;
  localparam int unsigned SEGMENTS_W = 4;
  localparam int unsigned SEG_IDX_W = 3;
  localparam int unsigned LLR_W = 8;
  localparam int unsigned APP_W = 10;
  localparam int unsigned MAG_W = 8;
  localparam int unsigned OFFSET_W = 4;
  localparam int unsigned DEG_MAX = 19;
  localparam int unsigned DEG_W = 5;
  localparam int unsigned COLS_MAX = 68;
  localparam int unsigned COL_W = 7;
  localparam int unsigned LAYERS_MAX = 46;
  localparam int unsigned LAYER_W = 6;
  localparam int unsigned ITER_W = 5;
  localparam int unsigned ILS_W = 3;
  localparam int unsigned FE_LANES = 64;

  localparam logic signed [LLR_W-1:0] LLR_MAX = 8'sd127;
  localparam logic signed [APP_W-1:0] APP_MAX = 10'sd511;

  // code and job field widths
  localparam int unsigned KP_W = 14;
  localparam int unsigned NCB_W = 15;
  localparam int unsigned E_W = 24;
  localparam int unsigned A_W = 21;
  localparam int unsigned CB_W = 8;
  localparam int unsigned TAG_W = 8;
  localparam int unsigned BUDGET_W = 32;
  localparam int unsigned LATENCY_W = 16;

  // bus widths
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned AXI_ADDR_W = 32;
  localparam int unsigned AXI_DATA_W = 512;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned BURST_BEATS_MAX = 8;
  localparam int unsigned BEAT_LEN_W = 3;
  localparam int unsigned READ_SLOTS = 32;
  localparam int unsigned READ_SLOTS_LO_MAX = 28;

  // rings
  localparam int unsigned RING_IDX_W = 11;
  localparam int unsigned RING_SIZE_MAX = 1024;
  localparam int unsigned PRIO_LO = 0;
  localparam int unsigned PRIO_HI = 1;

  // job index, the job-table entry of a dispatched job in its ring, and the table sizes
  localparam int unsigned JOB_IDX_W = 5;
  localparam int unsigned JOBS_LO = 32;
  localparam int unsigned JOBS_HI = 8;

  // APP banks
  localparam int unsigned BANKS = 3;
  localparam int unsigned BANK_W = 2;
  localparam logic [BANK_W-1:0] BANK_A = 2'd0;
  localparam logic [BANK_W-1:0] BANK_B = 2'd1;
  localparam logic [BANK_W-1:0] BANK_H = 2'd2;

  // AXI client ids, which are also the AXI ID of each client
  localparam int unsigned RD_CLIENTS = 7;
  localparam int unsigned RD_DESC = 0;
  localparam int unsigned RD_LLR_LO = 1;
  localparam int unsigned RD_LLR_HI = 2;
  localparam int unsigned RD_HARQ_LO = 3;
  localparam int unsigned RD_HARQ_HI = 4;
  localparam int unsigned RD_ENC_LO = 5;
  localparam int unsigned RD_ENC_HI = 6;

  localparam int unsigned WR_CLIENTS = 7;
  localparam int unsigned WR_REC = 0;
  localparam int unsigned WR_HARQ_LO = 1;
  localparam int unsigned WR_HARQ_HI = 2;
  localparam int unsigned WR_OUT_LO = 3;
  localparam int unsigned WR_OUT_HI = 4;
  localparam int unsigned WR_ENC_LO = 5;
  localparam int unsigned WR_ENC_HI = 6;

  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [2:0] AXI_SIZE_64B = 3'b110;

  // descriptor opcodes
  localparam logic [7:0] OP_DECODE = 8'h01;
  localparam logic [7:0] OP_ENCODE = 8'h02;

  // static cap constants, in cycles
  localparam int unsigned CAP_DESC_OVH = 24;
  localparam int unsigned CAP_FE_OVH = 32;
  localparam int unsigned CAP_SWAP_OVH = 32;
  localparam int unsigned CAP_TAIL_OVH = 48;
  localparam int unsigned CAP_INT_OVH = 256;
  localparam int unsigned FE_STAGE_BEATS = 128;

  // encode static cost constants, in cycles
  localparam int unsigned ENC_PAR_OVH = 64;
  localparam int unsigned ENC_CB_OVH = 64;
  localparam int unsigned ENC_PRE_OVH = 16;

  // encoder read bursts per ring
  localparam int unsigned ENC_READ_SLOTS = 4;

  // register defaults
  localparam logic [LATENCY_W-1:0] MEM_LATENCY_RESET = 16'd200;
  localparam logic [OFFSET_W-1:0] OMS_OFFSET_RESET = 4'd2;
  localparam logic PACK_ENABLE_RESET = 1'b1;

  // packed decode of small lifting sizes
  localparam int unsigned PACK_Z_MAX = 192;

  // error log codes
  typedef enum logic [3:0] {
    ERR_NONE = 4'd0,
    ERR_AXI_READ = 4'd1,
    ERR_AXI_WRITE = 4'd2,
    ERR_RECORD_WRITE = 4'd3,
    ERR_RING_OVERFLOW = 4'd4,
    ERR_RING_BUSY = 4'd5,
    ERR_APB_UNMAPPED = 4'd6,
    ERR_ABORT_DROPPED = 4'd7,
    ERR_DESCRIPTOR = 4'd8,
    ERR_LATE_COMPLETION = 4'd9
  } dlp_err_code_e;

  // 64-byte descriptor, word 0 at the lowest address
  typedef struct packed {
    logic [31:0] rsvd15;
    logic [31:0] rsvd14;
    logic [31:0] rsvd13;
    logic [31:0] status_addr;
    logic [31:0] out_addr;
    logic [31:0] harq_out_addr;
    logic [31:0] harq_in_addr;
    logic [31:0] src_addr;
    logic [31:0] rsvd7;
    logic [BUDGET_W-1:0] budget;
    logic [7:0] rsvd5;
    logic [E_W-1:0] e1;
    logic [CB_W-1:0] e0_count;
    logic [E_W-1:0] e0;
    logic rsvd3b;
    logic [NCB_W-1:0] ncb;
    logic [1:0] rsvd3a;
    logic [KP_W-1:0] kp;
    logic [31-A_W:0] rsvd2;
    logic [A_W-1:0] tbs;
    logic [CB_W-1:0] c;
    logic [2:0] rsvd1b;
    logic [ITER_W-1:0] max_it;
    logic [6:0] rsvd1a;
    logic [Z_W-1:0] z;
    logic done;
    logic [4:0] rsvd0;
    logic fence;
    logic harq_write;
    logic harq_combine;
    logic [3:0] qm;
    logic [1:0] rv;
    logic bg;
    logic [TAG_W-1:0] tag;
    logic [7:0] opcode;
  } dlp_desc_t;

  // job record, written over the descriptor slot
  typedef struct packed {
    logic [13*32-1:0] rsvd;
    logic [31:ITER_W] rsvd2;
    logic [ITER_W-1:0] cap;
    logic [31:0] cycles;
    logic done;
    logic [7:0] rsvd0;
    logic tb_crc_na;
    logic budget_overrun;
    logic budget_hit;
    logic desc_error;
    logic aborted;
    logic axi_error;
    logic tb_crc_pass;
    logic [TAG_W-1:0] tag;
    logic [7:0] opcode;
  } dlp_job_rec_t;

  // code-block record, one 32-bit word per code block
  typedef struct packed {
    logic [10:0] rsvd2;
    logic [ITER_W-1:0] cap;
    logic [2:0] rsvd1;
    logic [ITER_W-1:0] iterations;
    logic rsvd0;
    logic done;
    logic harq_suppressed;
    logic read_error;
    logic budget_hit;
    logic early_term;
    logic crc_na;
    logic crc_pass;
  } dlp_cb_rec_t;

  // code-block task, passed jobq -> rrec -> core -> out
  typedef struct packed {
    logic prio;
    logic [JOB_IDX_W-1:0] job;
    logic [RING_IDX_W-1:0] slot;
    logic [CB_W-1:0] cb_index;
    logic [CB_W-1:0] c;
    logic first_cb;
    logic last_cb;
    logic bg;
    logic [Z_W-1:0] z;
    logic [ILS_W-1:0] ils;
    logic [1:0] rv;
    logic [3:0] qm;
    logic [KP_W-1:0] kp;
    logic [KP_W-1:0] fillers;
    logic [NCB_W-1:0] ncb;
    logic [NCB_W-1:0] k0;
    logic [E_W-1:0] e;
    logic [AXI_ADDR_W-1:0] llr_addr;
    logic [AXI_ADDR_W-1:0] harq_in_addr;
    logic [AXI_ADDR_W-1:0] harq_out_addr;
    logic [AXI_ADDR_W-1:0] out_addr;
    logic [AXI_ADDR_W-1:0] status_addr;
    logic harq_combine;
    logic harq_write;
    logic [ITER_W-1:0] max_it;
    logic [ITER_W-1:0] cap;
    logic [OFFSET_W-1:0] offset;
    logic read_error;
    logic harq_suppressed;
  } dlp_cb_task_t;

  // finalize stream, 64 soft-buffer entries per beat from entry 0 upwards
  typedef struct packed {
    logic prio;
    logic last;
    logic [FE_LANES-1:0] filler;
    logic [FE_LANES-1:0][LLR_W-1:0] data;
  } dlp_fin_beat_t;

  // compressed check-to-variable record of one lane and layer
  typedef struct packed {
    logic [DEG_MAX-1:0] signs;
    logic [DEG_W-1:0]   idx;
    logic [MAG_W-1:0]   min2;
    logic [MAG_W-1:0]   min1;
  } dlp_c2v_rec_t;

  // decode result of one segment, sched -> llrmem
  typedef struct packed {
    logic [ITER_W-1:0] iterations;
    logic early_term;
  } dlp_seg_res_t;

  // decode result of a pack, sched -> llrmem
  typedef struct packed {
    logic [BANK_W-1:0] bank;
    dlp_seg_res_t [SEGMENTS_MAX-1:0] seg;
  } dlp_pack_res_t;

  // decode result of one code block, core -> out; segment 0 and pack_last for an unpacked one
  typedef struct packed {
    logic [BANK_W-1:0] bank;
    logic [SEG_IDX_W-1:0] segment;
    logic pack_last;
    logic [ITER_W-1:0] iterations;
    logic early_term;
  } dlp_dec_res_t;

  typedef struct packed {
    dlp_cb_task_t task_info;
    dlp_dec_res_t res;
  } dlp_dec_done_t;

  // code-block completion, out -> jobq
  typedef struct packed {
    logic prio;
    logic [JOB_IDX_W-1:0] job;
    logic last_cb;
    logic tb_crc_pass;
    logic write_error;
    dlp_cb_rec_t rec;
  } dlp_cb_done_t;

  // encode job, jobq -> enc, one per ring at a time
  typedef struct packed {
    logic prio;
    logic [RING_IDX_W-1:0] slot;
    logic [TAG_W-1:0] tag;
    logic bg;
    logic [Z_W-1:0] z;
    logic [ILS_W-1:0] ils;
    logic [1:0] rv;
    logic [3:0] qm;
    logic [A_W-1:0] tbs;
    logic [CB_W-1:0] c;
    logic [KP_W-1:0] kp;
    logic [KP_W-1:0] fillers;
    logic [NCB_W-1:0] ncb;
    logic [NCB_W-1:0] k0;
    logic [E_W-1:0] e0;
    logic [CB_W-1:0] e0_count;
    logic [E_W-1:0] e1;
    logic [AXI_ADDR_W-1:0] src_addr;
    logic [AXI_ADDR_W-1:0] dst_addr;
  } dlp_enc_job_t;

  // encode job end, enc -> jobq, after the last write response
  typedef struct packed {
    logic prio;
    logic [RING_IDX_W-1:0] slot;
    logic read_error;
    logic write_error;
  } dlp_enc_done_t;

  // codeword buffers of the encoder
  localparam int unsigned ENC_BUFS = 3;
  localparam int unsigned ENC_BUF_W = 2;
  localparam logic [ENC_BUF_W-1:0] ENC_BUF_HI = 2'd2;
  localparam int unsigned ENC_BIT_W = 32;

  // encoded code block, code stage -> rate stage inside dlp_enc
  typedef struct packed {
    logic prio;
    logic [RING_IDX_W-1:0] slot;
    logic no_cb;
    logic job_end;
    logic read_error;
    logic [ENC_BUF_W-1:0] buffer;
    logic [CB_W-1:0] cb_index;
    logic bg;
    logic [Z_W-1:0] z;
    logic [3:0] qm;
    logic [KP_W-1:0] kp;
    logic [KP_W-1:0] fillers;
    logic [NCB_W-1:0] ncb;
    logic [NCB_W-1:0] k0;
    logic [E_W-1:0] e;
    logic [AXI_ADDR_W-1:0] dst_addr;
    logic [ENC_BIT_W-1:0] out_bit;
  } dlp_enc_cb_t;

  // AXI client side
  typedef struct packed {
    logic ring;
    logic [RING_IDX_W-1:0] slot;
    logic [CB_W-1:0] cb_index;
  } dlp_rd_tag_t;

  // a read burst carries the job and code block whose work issued it, zero for a descriptor
  typedef struct packed {
    dlp_rd_tag_t tag;
    logic [AXI_ADDR_W-1:0] addr;
    logic [BEAT_LEN_W-1:0] len;
  } dlp_rd_cmd_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic err;
    logic last;
  } dlp_rd_beat_t;

  typedef struct packed {
    logic [AXI_ADDR_W-1:0] addr;
    logic [BEAT_LEN_W-1:0] len;
    logic [JOB_IDX_W-1:0] job;
  } dlp_wr_cmd_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic last;
  } dlp_wr_beat_t;

  // base-graph geometry
  function automatic logic [COL_W-1:0] bg_cols(input logic bg);
    return bg ? COL_W'(52) : COL_W'(68);
  endfunction

  function automatic logic [COL_W-1:0] bg_sys_cols(input logic bg);
    return bg ? COL_W'(10) : COL_W'(22);
  endfunction

  function automatic logic [LAYER_W-1:0] bg_rows(input logic bg);
    return bg ? LAYER_W'(42) : LAYER_W'(46);
  endfunction

  // v mod z for v < 512 by a ladder of conditional subtractions, steps high down to low
  function automatic logic [Z_W-1:0] mod_z_steps(input logic [Z_W-1:0] v, input logic [Z_W-1:0] z,
                                                 input int high, input int low);
    logic [Z_W+7:0] rem;
    rem = {8'd0, v};
    for (int step = 8; step >= 0; step--) begin
      if (step <= high && step >= low && rem >= ({8'd0, z} << step)) begin
        rem = rem - ({8'd0, z} << step);
      end
    end
    return rem[Z_W-1:0];
  endfunction

  function automatic logic [Z_W-1:0] mod_z(input logic [Z_W-1:0] v, input logic [Z_W-1:0] z);
    return mod_z_steps(v, z, 8, 0);
  endfunction

  // lifting-set index of a legal z, 7 when z is not legal
  function automatic logic [ILS_W-1:0] z_to_ils(input logic [Z_W-1:0] z);
    logic [Z_W-1:0] odd;
    logic found;
    odd   = z;
    found = 1'b0;
    for (int step = 0; step < Z_W; step++) begin
      if (!found && odd != '0 && !odd[0]) begin
        odd = odd >> 1;
      end else begin
        found = 1'b1;
      end
    end
    case (odd)
      9'd1, 9'd2: return 3'd0;
      9'd3: return 3'd1;
      9'd5: return 3'd2;
      9'd7: return 3'd3;
      9'd9: return 3'd4;
      9'd11: return 3'd5;
      9'd13: return 3'd6;
      9'd15: return 3'd7;
      default: return 3'd7;
    endcase
  endfunction

  function automatic logic z_legal(input logic [Z_W-1:0] z);
    logic legal;
    legal = 1'b0;
    for (int a = 2; a <= 15; a++) begin
      if (a == 2 || a == 3 || a == 5 || a == 7 || a == 9 || a == 11 || a == 13 || a == 15) begin
        for (int j = 0; j <= 7; j++) begin
          if ((a << j) <= 384 && z == Z_W'(a << j)) begin
            legal = 1'b1;
          end
        end
      end
    end
    return legal;
  endfunction

  // error log entry, ERR_HEAD0 fields in the low 20 bits and ERR_HEAD1 above
  typedef struct packed {
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_ID_W-1:0] axi_id;
    logic [TAG_W-1:0] tag;
    logic [2:0] channel;
    logic ring;
    dlp_err_code_e code;
  } dlp_err_entry_t;

  localparam logic [2:0] ERR_CHANNEL_NONE = 3'd0;
  localparam logic [2:0] ERR_CHANNEL_READ = 3'd1;
  localparam logic [2:0] ERR_CHANNEL_WRITE = 3'd2;

endpackage
