// Polar encoder with CRC attach, rate matching and uplink segmentation.
module cfec_encoder
  import cfec_pkg::*;
(
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    // Jobs
    input  logic                                  i_job_valid,
    output logic                                  o_job_ready,
    input  enc_job_t                              i_job,
    output logic                                  o_done_valid,
    input  logic                                  i_done_ready,
    output enc_done_t                             o_done,
    output logic                                  o_busy,
    // Code construction
    output logic                                  o_build_valid,
    input  logic                                  i_build_ready,
    output code_t                                 o_build_code,
    input  logic                                  i_build_done,
    // Code context reads
    output logic                                  o_ctx_req_valid,
    input  logic                                  i_ctx_req_ready,
    output logic                                  o_ctx_req_il,
    output logic [            ENC_CTX_ADDR_W-1:0] o_ctx_req_addr,
    input  logic                                  i_ctx_rsp_valid,
    input  logic [                  DM_ROW_W-1:0] i_ctx_info_row,
    input  logic [                  DM_ROW_W-1:0] i_ctx_pc_row,
    input  logic [ENC_IL_LANES-1:0][    IL_W-1:0] i_ctx_il,
    // DMA read client
    output logic                                  o_rd_req_valid,
    input  logic                                  i_rd_req_ready,
    output logic [                AXI_ADDR_W-1:0] o_rd_req_addr,
    output logic [                 DMA_LEN_W-1:0] o_rd_req_bytes,
    input  logic                                  i_rd_data_valid,
    output logic                                  o_rd_data_ready,
    input  logic [                AXI_DATA_W-1:0] i_rd_data,
    input  logic                                  i_rd_data_last,
    input  logic                                  i_rd_data_err,
    // DMA write client
    output logic                                  o_wr_req_valid,
    input  logic                                  i_wr_req_ready,
    output logic [                AXI_ADDR_W-1:0] o_wr_req_addr,
    output logic [                 DMA_LEN_W-1:0] o_wr_req_bytes,
    output logic                                  o_wr_data_valid,
    input  logic                                  i_wr_data_ready,
    output logic [                AXI_DATA_W-1:0] o_wr_data,
    input  logic                                  i_wr_done_valid,
    input  logic                                  i_wr_done_err
);

  typedef enum logic [2:0] {
    EN_IDLE,
    EN_LOAD,
    EN_BLOCK,
    EN_PRIME,
    EN_PLACE,
    EN_OUTPUT,
    EN_WRITE,
    EN_DONE
  } enc_state_e;

  // ---------------------------------------------------------------------------
  // JOB CONTROL
  // ---------------------------------------------------------------------------
  enc_state_e state_r;
  logic [15:0] tag_r;
  logic [A_W-1:0] a_r;
  logic [E_W-1:0] e_r;
  logic [15:0] rnti_r;
  logic [AXI_ADDR_W-1:0] out_addr_r;
  // The mode field is replaced by mode_r.
  // verilator lint_off UNUSEDSIGNAL
  code_t code_r;
  // verilator lint_on UNUSEDSIGNAL
  status_e status_r;
  logic block_r;  // code block in progress
  logic build_valid_r;
  logic built_r;
  logic wr_req_valid_r;
  logic wr_done_r;
  logic wr_err_r;
  logic load_done_r;

  logic accept;
  logic load_done;
  logic load_err;
  logic primed;
  logic transform_done;
  logic output_done;
  logic last_block;

  logic block_start;
  logic place_start;
  logic output_start;

  assign accept = i_job_valid && o_job_ready;
  assign last_block = !code_r.segmented || block_r;
  assign block_start = (state_r == EN_BLOCK);
  assign place_start = (state_r == EN_PRIME) && primed;
  assign output_start = (state_r == EN_PLACE) && transform_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= EN_IDLE;
      status_r <= ST_OK;
      block_r <= 1'b0;
      built_r <= 1'b0;
      wr_done_r <= 1'b0;
      wr_err_r <= 1'b0;
    end else begin
      if (i_build_done) begin
        built_r <= 1'b1;
      end
      if (i_wr_done_valid) begin
        wr_done_r <= 1'b1;
        wr_err_r  <= i_wr_done_err;
      end

      unique case (state_r)
        EN_IDLE: begin
          if (accept) begin
            state_r <= EN_LOAD;
            status_r <= ST_OK;
            block_r <= 1'b0;
            built_r <= 1'b0;
            wr_done_r <= 1'b0;
            wr_err_r <= 1'b0;
          end
        end

        EN_LOAD: begin
          if (load_done_r && built_r) begin
            if (load_err) begin
              status_r <= ST_LLR_READ_ERR;
              state_r  <= EN_DONE;
            end else begin
              state_r <= EN_BLOCK;
            end
          end
        end

        EN_BLOCK: begin
          state_r <= EN_PRIME;
        end

        EN_PRIME: begin
          if (primed) begin
            state_r <= EN_PLACE;
          end
        end

        EN_PLACE: begin
          if (transform_done) begin
            state_r <= EN_OUTPUT;
          end
        end

        EN_OUTPUT: begin
          if (output_done) begin
            if (last_block) begin
              state_r <= EN_WRITE;
            end else begin
              block_r <= 1'b1;
              state_r <= EN_BLOCK;
            end
          end
        end

        EN_WRITE: begin
          if (wr_done_r && !wr_req_valid_r) begin
            status_r <= wr_err_r ? ST_WRITE_ERR : ST_OK;
            state_r  <= EN_DONE;
          end
        end

        EN_DONE: begin
          if (i_done_ready) begin
            state_r <= EN_IDLE;
          end
        end

        default: begin
          state_r <= EN_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      tag_r <= i_job.tag;
      a_r <= i_job.a;
      e_r <= i_job.e;
      rnti_r <= i_job.rnti;
      out_addr_r <= i_job.out_addr;
    end
  end

  // The code parameters are taken from the job registers a cycle after the
  // handshake, and the rate-matching mode a cycle after that from the
  // registered N, because the package function is too deep for one cycle.
  logic code_load_r;
  logic mode_load_r;
  code_t code;
  rm_mode_e mode_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      code_load_r <= 1'b0;
      mode_load_r <= 1'b0;
    end else begin
      code_load_r <= accept;
      mode_load_r <= code_load_r;
    end
  end

  // A private copy of the sizes feeds the function, which keeps the fan-out
  // of a_r and e_r off this path.
  link_e code_link_r;
  logic [A_W-1:0] code_a_r;
  logic [E_W-1:0] code_e_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      code_link_r <= LINK_DL;
      code_a_r <= '0;
      code_e_r <= '0;
    end else if (accept) begin
      code_link_r <= i_job.link;
      code_a_r <= i_job.a;
      code_e_r <= i_job.e;
    end
  end

  always_ff @(posedge i_clk) begin
    if (code_load_r) begin
      code_r <= code_params(code_link_r, code_a_r, code_e_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (mode_load_r) begin
      if ((E_W + 1)'(code_r.e) >= ((E_W + 1)'(1) << code_r.log2n)) begin
        mode_r <= RM_REPEAT;
      end else if (((E_W + 5)'(code_r.k) << 4) <= ((E_W + 5)'(code_r.e) * (E_W + 5)'(7))) begin
        mode_r <= RM_PUNCTURE;
      end else begin
        mode_r <= RM_SHORTEN;
      end
    end
  end

  always_comb begin
    code = code_r;
    code.mode = mode_r;
  end

  // The payload may arrive before or after the code is built.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_done_r <= 1'b0;
    end else if (accept) begin
      load_done_r <= 1'b0;
    end else if (load_done) begin
      load_done_r <= 1'b1;
    end
  end

  assign o_job_ready = (state_r == EN_IDLE) && i_rst_n;
  assign o_done_valid = (state_r == EN_DONE);
  assign o_done.tag = tag_r;
  assign o_done.status = status_r;
  assign o_busy = (state_r != EN_IDLE);

  // ---------------------------------------------------------------------------
  // CODE CONSTRUCTION REQUEST
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      build_valid_r <= 1'b0;
    end else if (mode_load_r) begin
      build_valid_r <= 1'b1;
    end else if (i_build_ready) begin
      build_valid_r <= 1'b0;
    end
  end

  assign o_build_valid = build_valid_r;
  assign o_build_code  = code;

  // ---------------------------------------------------------------------------
  // OUTPUT REQUEST
  // ---------------------------------------------------------------------------
  // One write covers the whole job, both code blocks and the odd bit included.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_req_valid_r <= 1'b0;
    end else if ((state_r == EN_LOAD) && load_done_r && built_r && !load_err) begin
      wr_req_valid_r <= 1'b1;
    end else if (i_wr_req_ready) begin
      wr_req_valid_r <= 1'b0;
    end
  end

  assign o_wr_req_valid = wr_req_valid_r;
  assign o_wr_req_addr  = out_addr_r;
  assign o_wr_req_bytes = (DMA_LEN_W'(e_r) + DMA_LEN_W'(7)) >> 3;

  // ---------------------------------------------------------------------------
  // BLOCK PARAMETERS
  // ---------------------------------------------------------------------------
  logic [4:0] crc_len;
  logic [A_W-1:0] block_bits;
  logic filler;
  logic [11:0] first_bit;

  always_comb begin
    unique case (code_r.crc)
      CRC_11:  crc_len = 5'd11;
      CRC_6:   crc_len = 5'd6;
      default: crc_len = 5'd24;
    endcase
    block_bits = A_W'(code_r.k) - A_W'(crc_len);
    filler = code_r.segmented && a_r[0];
    first_bit = (block_r ? 12'(block_bits) : 12'd0) + 12'd1 - 12'(filler);
  end

  // ---------------------------------------------------------------------------
  // STEPS
  // ---------------------------------------------------------------------------
  logic [ENC_PAY_W-1:0] payload;
  logic il_valid;
  logic [ENC_IL_LANES-1:0][IL_W-1:0] il;
  logic [DM_ROW_W-1:0] info_bits;
  logic [7:0] info_fill;
  logic take;
  logic [$clog2(DM_ROW_W):0] take_count;
  logic row_valid;
  logic row_ready;
  logic [DM_ROW_W-1:0] row;
  logic row_last;
  logic [N_MAX-1:0] x;

  cfec_enc_load u_load (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_start        (accept),
      .i_addr         (i_job.in_addr),
      .i_a            (i_job.a),
      .o_done         (load_done),
      .o_err          (load_err),
      .o_payload      (payload),
      .o_rd_req_valid (o_rd_req_valid),
      .i_rd_req_ready (i_rd_req_ready),
      .o_rd_req_addr  (o_rd_req_addr),
      .o_rd_req_bytes (o_rd_req_bytes),
      .i_rd_data_valid(i_rd_data_valid),
      .o_rd_data_ready(o_rd_data_ready),
      .i_rd_data      (i_rd_data),
      .i_rd_data_last (i_rd_data_last),
      .i_rd_data_err  (i_rd_data_err)
  );

  cfec_enc_info u_info (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (block_start),
      .i_link      (code_r.link),
      .i_crc       (code_r.crc),
      .i_a         (a_r),
      .i_block_bits(block_bits),
      .i_k         (code_r.k),
      .i_first     (first_bit),
      .i_rnti      (rnti_r),
      .i_payload   (payload),
      .o_primed    (primed),
      .i_il_valid  (il_valid),
      .i_il        (il),
      .o_bits      (info_bits),
      .o_fill      (info_fill),
      .i_take      (take),
      .i_take_count(take_count)
  );

  cfec_enc_place u_place (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_start        (place_start),
      .i_link         (code_r.link),
      .i_k            (code_r.k),
      .i_log2n        (code_r.log2n),
      .o_ctx_req_valid(o_ctx_req_valid),
      .i_ctx_req_ready(i_ctx_req_ready),
      .o_ctx_req_il   (o_ctx_req_il),
      .o_ctx_req_addr (o_ctx_req_addr),
      .i_ctx_rsp_valid(i_ctx_rsp_valid),
      .i_ctx_info_row (i_ctx_info_row),
      .i_ctx_pc_row   (i_ctx_pc_row),
      .i_ctx_il       (i_ctx_il),
      .o_il_valid     (il_valid),
      .o_il           (il),
      .i_bits         (info_bits),
      .i_fill         (info_fill),
      .o_take         (take),
      .o_take_count   (take_count),
      .o_row_valid    (row_valid),
      .i_row_ready    (row_ready),
      .o_row          (row),
      .o_row_last     (row_last)
  );

  cfec_enc_transform u_transform (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (block_start),
      .i_row_valid(row_valid),
      .o_row_ready(row_ready),
      .i_row      (row),
      .i_row_last (row_last),
      .o_done     (transform_done),
      .o_x        (x)
  );

  cfec_enc_ratematch u_ratematch (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_job_start    (accept),
      .i_start        (place_start),
      .i_go           (output_start),
      .i_link         (code_r.link),
      .i_log2n        (code_r.log2n),
      .i_mode         (code.mode),
      .i_e            (code_r.e),
      .i_last         (last_block),
      .i_odd_tail     (code_r.segmented && e_r[0]),
      .i_x            (x),
      .o_done         (output_done),
      .o_wr_data_valid(o_wr_data_valid),
      .i_wr_data_ready(i_wr_data_ready),
      .o_wr_data      (o_wr_data)
  );

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic past_rst_n;  // reset one cycle back, so that the checks also skip the edge after a one-cycle reset

  always_ff @(posedge i_clk) past_rst_n <= i_rst_n;

  a_done_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      i_rst_n && o_done_valid && !i_done_ready |=> o_done_valid && $stable(
      o_done
  ));

  a_build_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      i_rst_n && o_build_valid && !i_build_ready |=> o_build_valid && $stable(
      o_build_code
  ));

  a_wr_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      i_rst_n && o_wr_req_valid && !i_wr_req_ready |=> o_wr_req_valid && $stable(
      {o_wr_req_addr, o_wr_req_bytes}
  ));

  a_one_build_per_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      i_build_done |-> (state_r == EN_LOAD) && !built_r);

  a_one_write_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      i_wr_done_valid |-> (state_r inside {EN_BLOCK, EN_PRIME, EN_PLACE, EN_OUTPUT, EN_WRITE}) &&
      !wr_done_r);

  a_no_data_before_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      o_wr_data_valid |-> (state_r inside {EN_OUTPUT, EN_BLOCK, EN_PRIME, EN_PLACE, EN_WRITE}));
`endif

endmodule
