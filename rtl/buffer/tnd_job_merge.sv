module tnd_job_merge
  import tnd_pkg::*;
  import tnd_buffer_pkg::*;
(
    input eng_op_e                  i_op,
    input job_row_t                 i_row,
    input logic                     i_row_dbe,
    input logic                     i_lost,
    input logic       [N_FLAGS-1:0] i_flags,
    input job_snap_t                i_snap,
    input job_close_t               i_close,
    input det_rsp_t                 i_det,
    input tr_rsp_t                  i_tr,
    input cr_rsp_t                  i_cr,

    output job_row_t               o_row,
    output logic     [N_FLAGS-1:0] o_flags,
    output logic                   o_free_chain,
    output logic     [ PAGE_W-1:0] o_free_head,
    output logic     [ PAGE_W-1:0] o_free_tail
);

  // the job number of an event travels with the engine
  logic unused_ev;
  assign unused_ev = ^{i_snap.valid, i_snap.job, i_close.valid, i_close.job, i_det.valid, i_det.job,
                       i_tr.valid, i_tr.job, i_cr.valid, i_cr.job, i_snap.gen, i_close.gen,
                       i_det.gen, i_tr.gen, i_cr.gen};

  // a job with a control error may hold a broken carrier, and it is not granted again
  // before its result arrives, so it takes the result whatever the carrier
  logic det_match;
  assign det_match = (i_row.carrier == i_det.carrier) || i_flags[FL_CTRL] || i_row_dbe;

  // a lost event is applied only when its key names this job's carrier
  logic lost_apply;

  always_comb begin
    lost_apply = i_lost;
    if ((i_op == OP_DET) && (!det_match || i_flags[FL_DET])) lost_apply = 1'b0;
  end

  always_comb begin
    o_row = i_row;
    o_flags = i_flags;
    o_free_chain = 1'b0;
    o_free_head = i_close.head;
    o_free_tail = i_close.tail;

    unique case (i_op)
      OP_SNAP: begin
        o_row.snap = i_snap.snap;
      end
      OP_CLOSE: begin
        o_row.head         = i_close.head;
        o_row.tail         = i_close.tail;
        o_row.spacing      = i_close.spacing;
        o_row.step         = i_close.step;
        o_row.step_offset  = i_close.step_offset;
        o_row.sbe          = i_row.sbe || i_close.sbe;
        o_row.dbe          = i_row.dbe || i_close.dbe;
        o_flags[FL_CLOSED] = 1'b1;
        o_flags[FL_DUE]    = !i_close.aborted && (i_close.cause == CAUSE_NONE);
        if (i_close.aborted || (i_close.cause != CAUSE_NONE)) begin
          if (i_close.cause != CAUSE_NONE) begin
            o_row.status = ST_DROPPED;
            o_row.cause  = i_close.cause;
          end else if (i_row.status != ST_DROPPED) begin
            o_row.status = ST_NOT_DETECTED;
          end
          o_flags[FL_SKIP] = 1'b1;
          o_free_chain     = !i_close.aborted;
        end else if (i_flags[FL_SKIP] || i_row_dbe) begin
          // skipped before the close: the chain goes back now if the detector result is
          // in, and otherwise waits for it, because the correlator may still read its
          // pages. the event's head and tail are good even when the row is not
          if (i_flags[FL_DET]) o_free_chain = 1'b1;
          else o_flags[FL_CHAIN] = 1'b1;
        end else begin
          o_flags[FL_CHAIN] = 1'b1;
        end
      end
      OP_DET: begin
        // a late result for a job freed and granted again is ignored
        if (det_match && !i_flags[FL_DET]) begin
          o_row.short_field = ESN0_W'(i_det.offset);
          o_row.uw_frac     = i_det.frac;
          o_row.freq        = i_det.coarse_freq;
          o_row.sbe         = i_row.sbe || i_det.sbe;
          o_row.dbe         = i_row.dbe || i_det.dbe;
          o_flags[FL_DET]   = 1'b1;
          o_flags[FL_GO]    = i_det.detected;
          if (!i_det.detected) begin
            if (i_row.status == ST_DECODED) o_row.status = ST_NOT_DETECTED;
            if (i_det.lost && (i_row.status != ST_DROPPED)) begin
              o_row.status = ST_DROPPED;
              o_row.cause  = CAUSE_CTRL_MEM;
            end
            o_flags[FL_SKIP]  = 1'b1;
            o_flags[FL_CHAIN] = 1'b0;
            o_free_chain      = i_flags[FL_CHAIN] && !i_row_dbe;
            o_free_head       = i_row.head;
            o_free_tail       = i_row.tail;
          end else if (i_flags[FL_SKIP]) begin
            o_flags[FL_CHAIN] = 1'b0;
            o_free_chain      = i_flags[FL_CHAIN] && !i_row_dbe;
            o_free_head       = i_row.head;
            o_free_tail       = i_row.tail;
          end
        end
      end
      OP_TR: begin
        o_row.head        = i_tr.head;
        o_row.cfg.tr_loop = tr_loop_t'(i_tr.timing_offset);
        o_row.sbe         = i_row.sbe || i_tr.sbe;
        o_row.dbe         = i_row.dbe || i_tr.dbe || i_flags[FL_WR_LOST];
        o_flags[FL_TR]    = 1'b1;
        // a broken sample link aborts the burst, which gives its symbol chain back here
        // because carrier recovery will skip it
        if (i_tr.ctrl) begin
          o_flags[FL_TR]   = 1'b0;
          o_flags[FL_CTRL] = 1'b1;
          o_flags[FL_SKIP] = 1'b1;
          o_free_chain     = !i_row_dbe && (i_row.n_symbols != '0);
          o_free_head      = i_tr.head;
          o_free_tail      = i_tr.tail;
        end else if (i_row_dbe) begin
          // the row's error aborts the burst, and carrier recovery will skip it
          o_free_chain = 1'b1;
          o_free_head  = i_tr.head;
          o_free_tail  = i_tr.tail;
        end
      end
      OP_CR: begin
        o_row.short_field = i_cr.esn0;
        o_row.freq        = i_cr.freq_offset;
        o_row.sbe         = i_row.sbe || i_cr.sbe;
        o_row.dbe         = i_row.dbe || i_cr.dbe;
        o_flags[FL_CR]    = 1'b1;
        // a broken symbol link drops the burst in the same flag write that lets egress read
        // the record, so no header can leave without the drop
        if (i_cr.ctrl) begin
          o_row.cfg.tr_loop = '0;
          o_row.short_field = '0;
          o_row.freq        = '0;
          o_row.dbe         = 1'b1;
          o_flags[FL_CTRL]  = 1'b1;
          o_flags[FL_SKIP]  = 1'b1;
        end
      end
      default: begin
      end
    endcase

    // a lost event keeps only its key, so the job ends as a control memory error;
    // the chain of a lost close or timing result is left to the reclaim walk
    if (i_lost) begin
      o_row        = i_row;
      o_flags      = i_flags;
      o_free_chain = 1'b0;
      o_free_head  = i_row.head;
      o_free_tail  = i_row.tail;
      if (lost_apply) begin
        o_row.status      = ST_DROPPED;
        o_row.cause       = CAUSE_CTRL_MEM;
        o_row.dbe         = 1'b1;
        o_flags[FL_CTRL]  = 1'b1;
        o_flags[FL_SKIP]  = 1'b1;
        o_flags[FL_GO]    = 1'b0;
        o_flags[FL_CHAIN] = 1'b0;
        unique case (i_op)
          OP_CLOSE: begin
            o_flags[FL_CLOSED] = 1'b1;
            o_flags[FL_DUE]    = !i_close.aborted;
          end
          OP_DET: begin
            o_flags[FL_DET] = 1'b1;
            o_free_chain    = i_flags[FL_CHAIN] && !i_row_dbe;
          end
          OP_CR: begin
            o_row.cfg.tr_loop = '0;
            o_row.short_field = '0;
            o_row.freq        = '0;
            o_flags[FL_CR]    = 1'b1;
          end
          default: begin
          end
        endcase
      end
    end

    // a double error in the row aborts the job and leaves its chain to the reclaim walk,
    // except at a close, which writes the chain's head and tail into the row
    if (i_row_dbe) begin
      o_flags[FL_CTRL] = 1'b1;
      o_flags[FL_SKIP] = 1'b1;
      if (i_op != OP_CLOSE) o_flags[FL_CHAIN] = 1'b0;
    end
  end

endmodule
