// Tile fetch: announces every RB tile of a job to ingress and issues its channel and sample row reads.
module kt_tile_fetch
  import kt_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
           kt_ctx_if.user                  ctx,
           kt_job_if.dst                   job,
           kt_tile_if.src                  tile,
           kt_rd_if.requester              chn_rd,
           kt_rd_if.requester              smp_rd,
    output logic              [KtTags-1:0] busy_tag
);

  localparam int RowW = 4;
  localparam int ChnRowsW = 5;  // 1 to 16 layers
  localparam int StepW = 12;  // 48 B bytes per tile, at most 3072

  typedef enum logic [1:0] {
    StIdle,
    StAnnounce,
    StReads
  } state_e;

  state_e                state;
  logic                  run;
  logic                  start;
  logic                  stopping;
  logic                  tile_done;
  logic                  tile_taken;
  logic                  outputs_free;
  logic   [         6:0] start_antennas;
  logic   [   KtRbW-1:0] start_rbs;
  logic                  start_split;

  // JOB PARAMETERS
  logic   [  KtTagW-1:0] job_tag;
  logic   [ChnRowsW-1:0] layers;
  logic   [KtBeatsW-1:0] chn_beats;
  logic   [KtBeatsW-1:0] smp_beats;
  logic   [        31:0] chn_stride;
  logic   [        31:0] smp_stride;
  logic   [   StepW-1:0] tile_step;
  logic                  split;  // 64 antennas above 8 layers, tiles announced in two halves

  // TILE POSITION
  logic   [   KtRbW-1:0] tiles_left;
  logic   [   KtRbW-1:0] tile_index;
  logic   [ KtAddrW-1:0] chn_tile_addr;
  logic   [ KtAddrW-1:0] smp_tile_addr;
  logic                  tile_valid;
  logic                  tile_last;
  logic                  tile_upper;
  logic                  tile_end;

  // ROW STREAMS
  logic   [ChnRowsW-1:0] chn_left;
  logic   [    RowW-1:0] chn_row;
  logic   [ KtAddrW-1:0] chn_addr;
  logic                  chn_load;
  logic                  chn_free;
  logic                  chn_valid;
  logic   [ KtAddrW-1:0] chn_req_addr;
  logic   [    RowW-1:0] chn_req_row;
  logic   [    RowW-1:0] smp_left;
  logic   [    RowW-1:0] smp_row;
  logic   [ KtAddrW-1:0] smp_addr;
  logic                  smp_load;
  logic                  smp_free;
  logic                  smp_valid;
  logic   [ KtAddrW-1:0] smp_req_addr;
  logic   [    RowW-1:0] smp_req_row;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run <= 1'b0;
    end else begin
      run <= 1'b1;
    end
  end

  // JOB START
  assign job.ready = run && (state == StIdle);
  assign start = job.valid && job.ready && !job.no_data && !ctx.abort[job.tag];
  assign start_antennas = ctx.ctx[job.tag].antennas;
  assign start_rbs = ctx.ctx[job.tag].rb_count;
  assign start_split = (start_antennas == 7'd64) && (ctx.ctx[job.tag].layers > 5'd8);
  assign stopping = (state != StIdle) && ctx.abort[job_tag];

  always_ff @(posedge clk) begin
    if (start) begin
      job_tag <= job.tag;
      layers <= ctx.ctx[job.tag].layers;
      split <= start_split;
      chn_beats <= start_split ? KtBeatsW'(6'd24) :
          KtBeatsW'(start_antennas >> 1) + KtBeatsW'(start_antennas >> 2);
      smp_beats <= KtBeatsW'(start_antennas >> 2) + KtBeatsW'(start_antennas >> 3);
      chn_stride <= ctx.ctx[job.tag].chn_stride;
      smp_stride <= ctx.ctx[job.tag].smp_stride;
      tile_step <= (StepW'(start_antennas) << 5) + (StepW'(start_antennas) << 4);
    end
  end

  // SEQUENCE
  // An aborted job stops issuing at once, but a request already on a link stays valid until it
  // is accepted, and the job ends only when no link holds one. A split tile is announced and
  // read in two halves of six subcarriers, the samples all with the first.
  assign chn_free = !chn_valid || chn_rd.req_ready;
  assign smp_free = !smp_valid || smp_rd.req_ready;
  assign tile_taken = tile_valid && tile.ready;
  assign outputs_free = chn_free && smp_free && (!tile_valid || tile.ready);
  assign tile_done = (state == StReads) && (chn_left == '0) && (smp_left == '0) && chn_free &&
      smp_free;
  assign tile_end = tile_done && (!split || tile_upper);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= StIdle;
    end else if (stopping) begin
      if (outputs_free) begin
        state <= StIdle;
      end
    end else begin
      case (state)
        StIdle: begin
          if (start) begin
            state <= StAnnounce;
          end
        end
        StAnnounce: begin
          if (tile_taken) begin
            state <= StReads;
          end
        end
        StReads: begin
          if (tile_done) begin
            state <= (tile_end && tile_last) ? StIdle : StAnnounce;
          end
        end
        default: state <= StIdle;
      endcase
    end
  end

  // TILE ANNOUNCEMENT
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tile_valid <= 1'b0;
    end else if (start || (tile_done && !(tile_end && tile_last) && !stopping)) begin
      tile_valid <= 1'b1;
    end else if (tile.ready) begin
      tile_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tile_upper <= 1'b0;
    end else if (start || tile_end) begin
      tile_upper <= 1'b0;
    end else if (tile_done) begin
      tile_upper <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      tiles_left <= start_rbs;
      tile_index <= '0;
      tile_last <= start_rbs == KtRbW'(1'b1);
      chn_tile_addr <= ctx.ctx[job.tag].chn_addr;
      smp_tile_addr <= ctx.ctx[job.tag].smp_addr;
    end else if (tile_end) begin
      tiles_left <= tiles_left - 1'b1;
      tile_index <= tile_index + 1'b1;
      tile_last  <= tiles_left == KtRbW'(2'd2);
    end else if ((state == StAnnounce) && tile_taken && (!split || tile_upper)) begin
      chn_tile_addr <= chn_tile_addr + KtAddrW'(tile_step);
      smp_tile_addr <= smp_tile_addr + KtAddrW'(tile_step);
    end
  end

  assign tile.valid = tile_valid;
  assign tile.tag   = job_tag;
  assign tile.tile  = tile_index;
  assign tile.last  = tile_last;
  assign tile.upper = tile_upper;

  // ROW STREAMS
  assign chn_load   = (state == StReads) && !stopping && (chn_left != '0) && chn_free;
  assign smp_load   = (state == StReads) && !stopping && (smp_left != '0) && smp_free;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chn_left <= '0;
      smp_left <= '0;
    end else if ((state == StAnnounce) && tile_taken && !stopping) begin
      chn_left <= layers;
      smp_left <= tile_upper ? '0 : RowW'(KtSymbols);
    end else begin
      if (chn_load) begin
        chn_left <= chn_left - 1'b1;
      end
      if (smp_load) begin
        smp_left <= smp_left - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if ((state == StAnnounce) && tile_taken) begin
      chn_row  <= '0;
      chn_addr <= chn_tile_addr + (tile_upper ? KtAddrW'(tile_step >> 1) : '0);
      smp_row  <= '0;
      smp_addr <= smp_tile_addr;
    end else begin
      if (chn_load) begin
        chn_row  <= chn_row + 1'b1;
        chn_addr <= chn_addr + KtAddrW'(chn_stride);
      end
      if (smp_load) begin
        smp_row  <= smp_row + 1'b1;
        smp_addr <= smp_addr + KtAddrW'(smp_stride);
      end
    end
  end

  // READ REQUESTS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chn_valid <= 1'b0;
      smp_valid <= 1'b0;
    end else begin
      if (chn_load) begin
        chn_valid <= 1'b1;
      end else if (chn_rd.req_ready) begin
        chn_valid <= 1'b0;
      end
      if (smp_load) begin
        smp_valid <= 1'b1;
      end else if (smp_rd.req_ready) begin
        smp_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (chn_load) begin
      chn_req_addr <= chn_addr;
      chn_req_row  <= chn_row;
    end
    if (smp_load) begin
      smp_req_addr <= smp_addr;
      smp_req_row  <= smp_row;
    end
  end

  assign chn_rd.req_valid = chn_valid;
  assign chn_rd.req_addr = chn_req_addr;
  assign chn_rd.req_beats = chn_beats;
  assign chn_rd.req_route = '{
          tag: job_tag,
          dst: KT_DST_CHAN,
          tile: tile_index,
          row: chn_req_row,
          beat: tile_upper ? 6'(chn_beats) : '0
      };
  assign smp_rd.req_valid = smp_valid;
  assign smp_rd.req_addr = smp_req_addr;
  assign smp_rd.req_beats = smp_beats;
  assign smp_rd.req_route = '{
          tag: job_tag,
          dst: KT_DST_SMP,
          tile: tile_index,
          row: smp_req_row,
          beat: '0
      };

  // BUSY PER TAG
  always_comb begin
    busy_tag = '0;
    if (state != StIdle) begin
      busy_tag[job_tag] = 1'b1;
    end
  end

endmodule
