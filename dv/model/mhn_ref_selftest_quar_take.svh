    // WAITS AT THE QUARANTINE CYCLE
    // Node n's WriteUniqueFull of a line of its own gets its DBIDResp and no
    // data, so its write data wait expires in cycle c_q with the DAT link
    // quiet. Every other wait of n then ends in c_q: a flit of n valid at the
    // port in c_q - 1 is taken and one valid in c_q is refused. Each case
    // takes a line of its own for the cause and one more for the wait.
    int quar_take_line = 200;

    task automatic quar_cause(bit [10:0] n, output int c_q);
      bit [47:0] c = line_addr(quar_take_line++);
      req(n, 12'hC0, `MHN_OP_WRITE_UNIQUE_FULL, c, 0);
      tick(3);
      c_q = t_cyc + 64 + 1;
      rsp_out(n, 12'hC0, `MHN_RSP_DBID_RESP, 0, 7'd60);
    endtask

    // Or n's ReadShared of a line of its own gets its CompData and no
    // CompAck, so the CompAck wait expires in c_q. No DAT flit can end it.
    bit quar_by_ack = 0;

    task automatic quar_cause_ack(bit [10:0] n, output int c_q);
      bit [47:0] c = line_addr(quar_take_line++);
      req(n, 12'hC0, `MHN_OP_READ_SHARED, c, 1);
      tick(3);
      ar(6'd0, c);
      tick(4);
      rdat(6'd0, pattern(1999));
      c_q = t_cyc + 1 + 64 + 1;
      cdata(n, 12'hC0, 7'd60, `MHN_ST_UC, pattern(1999));
      quar_by_ack = 1;
    endtask

    // the cause's own Comp, then the counts once every record is written
    task automatic quar_cause_end(bit [10:0] n, int c_q);
      while (t_cyc <= c_q) tick();
      if (!quar_by_ack) rsp_out(n, 12'hC0, `MHN_RSP_COMP, `MHN_ST_I, 7'd60, `MHN_ERR_NDERR);
    endtask

    task automatic quar_counts(int c_q, int quarantined, int owner_lost = 0);
      while (t_cyc < c_q + 70) tick();
      apb_rd(`MHN_REG_CLASS_COUNT + 4 * `MHN_FC_WDATA_TIMEOUT, quar_by_ack ? 0 : 1);
      apb_rd(`MHN_REG_CLASS_COUNT + 4 * `MHN_FC_COMPACK_TIMEOUT, quar_by_ack ? 1 : 0);
      quar_by_ack = 0;
      apb_rd(`MHN_REG_CLASS_COUNT + 4 * `MHN_FC_QUARANTINED, quarantined);
      apb_rd(`MHN_REG_CLASS_COUNT + 4 * `MHN_FC_OWNER_LOST, owner_lost);
    endtask

    // One write beat of n, valid at the port in cycle c
    task automatic beat_at(int c, bit [10:0] n, bit [6:0] trk, bit [3:0] op, bit [511:0] d, bit beat,
                           bit [2:0] resp = 0, bit [63:0] be = '1);
      while (t_cyc < c) tick();
      dat_in(n, trk, op, d, resp, be, 0, 0, beat);
    endtask

    // X's WriteNoSnpFull (or WriteUniquePtl cancelled) with its last beat
    // valid at c_q + off. Taken: Comp OK, and the line is written unless
    // cancelled. Refused: QUARANTINED, Comp NDERR and nothing written. With
    // both set the played slice posts the data and answers NDERR as well.
    task automatic quar_write_beat(int off, bit cancel = 0, bit both = 0);
      bit [47:0] b = line_addr(quar_take_line++);
      bit [511:0] d = pattern(2001 + off);
      bit [6:0] op = cancel ? `MHN_OP_WRITE_UNIQUE_PTL : `MHN_OP_WRITE_NO_SNP_FULL;
      bit [3:0] dop = cancel ? `MHN_DAT_WRITE_DATA_CANCEL : `MHN_DAT_NON_COPY_BACK_WR_DATA;
      string what = cancel ? "WriteDataCancel beat" : "WriteNoSnpFull beat";
      bit taken = off < 0;
      int c_q;
      if (both) begin_case($sformatf("last %s at quarantine cycle %0d posted and answered NDERR", what, off), "RESPERR");
      else if (taken) begin_case($sformatf("last %s at quarantine cycle %0d: taken, Comp OK", what, off));
      else begin_case($sformatf("last %s at quarantine cycle +%0d: refused, Comp NDERR", what, off));
      quar_cause(NX, c_q);
      if (cancel) req(NX, 12'hC1, op, b, 0);
      else req(NX, 12'hC1, op, b, 0, 1, 6, 4'b0000, 0);
      tick(2);
      rsp_out(NX, 12'hC1, `MHN_RSP_DBID_RESP, 0, 7'd61);
      beat_at(c_q + off - (taken ? 1 : 3), NX, 7'd61, dop, d, 0);
      beat_at(c_q + off, NX, 7'd61, dop, d, 1);
      quar_cause_end(NX, c_q);
      if ((taken || both) && !cancel) axw(6'd1, b, d);
      rsp_out(NX, 12'hC1, `MHN_RSP_COMP, `MHN_ST_I, 7'd61, taken && !both ? `MHN_ERR_OK : `MHN_ERR_NDERR);
      if ((taken || both) && !cancel) begin
        tick(2);
        bresp_in(6'd1);
      end
      quar_counts(c_q, taken ? 0 : 1);
      end_case();
    endtask

    // WDATA_TIMEOUT is lowered to 16 long after X's first write got its
    // DBIDResp. No write data wait expires in the first cycle the new value
    // holds, so the wait expires in the cycle after, c_q. X's second write
    // has its last beat valid at c_q + off: taken before c_q, refused in it.
    task automatic quar_lowered_timeout(int off);
      bit [47:0] b = line_addr(quar_take_line++);
      bit [511:0] d = pattern(2901);
      bit taken = off < 0;
      int c_q0;
      int c_q;
      if (taken) begin_case($sformatf("last write beat %0d cycle before a lowered WDATA_TIMEOUT's first expiry: taken", -off));
      else begin_case("last write beat in a lowered WDATA_TIMEOUT's first expiry cycle: refused");
      quar_cause(NX, c_q0);
      req(NX, 12'hC1, `MHN_OP_WRITE_NO_SNP_FULL, b, 0, 1, 6, 4'b0000, 0);
      while (t_cyc < c_q0 - 65 + 35) tick();
      rsp_out(NX, 12'hC1, `MHN_RSP_DBID_RESP, 0, 7'd61);
      beat_at(c_q0 - 65 + 37, NX, 7'd61, `MHN_DAT_NON_COPY_BACK_WR_DATA, d, 0);
      while (t_cyc < c_q0 - 65 + 39) tick();
      apb_wr(`MHN_REG_WDATA_TIMEOUT, 16);
      c_q = t_cyc + 1;
      beat_at(c_q + off, NX, 7'd61, `MHN_DAT_NON_COPY_BACK_WR_DATA, d, 1);
      quar_cause_end(NX, c_q);
      if (taken) axw(6'd1, b, d);
      rsp_out(NX, 12'hC1, `MHN_RSP_COMP, `MHN_ST_I, 7'd61, taken ? `MHN_ERR_OK : `MHN_ERR_NDERR);
      if (taken) begin
        tick(2);
        bresp_in(6'd1);
      end
      quar_counts(c_q, taken ? 0 : 1);
      end_case();
    endtask

    // A's WriteNoSnpFull with beat 0 valid at c_q - 1 and beat 1 at c_q,
    // while A's CompAck wait expires: beat 0 is taken and beat 1 refused,
    // so the write ends as a write data timeout and nothing of it is
    // written. With both set the played slice writes beat 0.
    task automatic quar_split_beats(bit both = 0);
      bit [47:0] b = line_addr(quar_take_line++);
      bit [511:0] d = pattern(2051);
      int c_q;
      if (both) begin_case("write beat 0 before the quarantine cycle and beat 1 in it, beat 0 written", "MEMORY_WRITE");
      else begin_case("write beat 0 before the quarantine cycle and beat 1 in it: nothing written, Comp NDERR");
      quar_cause_ack(NA, c_q);
      req(NA, 12'hC1, `MHN_OP_WRITE_NO_SNP_FULL, b, 0, 1, 6, 4'b0000, 0);
      tick(2);
      rsp_out(NA, 12'hC1, `MHN_RSP_DBID_RESP, 0, 7'd61);
      beat_at(c_q - 1, NA, 7'd61, `MHN_DAT_NON_COPY_BACK_WR_DATA, d, 0);
      beat_at(c_q, NA, 7'd61, `MHN_DAT_NON_COPY_BACK_WR_DATA, d, 1);
      quar_cause_end(NA, c_q);
      if (both) begin
        axw(6'd1, b, d, {32'h0, 32'hFFFF_FFFF});
        tick(2);
        bresp_in(6'd1);
      end
      rsp_out(NA, 12'hC1, `MHN_RSP_COMP, `MHN_ST_I, 7'd61, `MHN_ERR_NDERR);
      quar_counts(c_q, 1);
      end_case();
    endtask

    // A's WriteBackFull of the line it owns, last beat valid at c_q + off.
    // Taken: the data is written. Refused: the line is posted poisoned and
    // OWNER_LOST logged. With both set the played slice does both.
    task automatic quar_copyback_beat(int off, bit both = 0);
      bit [47:0] b = line_addr(quar_take_line++);
      bit [511:0] d1 = pattern(2101);
      bit [511:0] d2 = pattern(2102 + off);
      bit taken = off < 0;
      int c_q;
      if (both) begin_case($sformatf("owner's last WriteBackFull beat at quarantine cycle %0d posted and poisoned", off),
                           "MEMORY_WRITE");
      else if (taken) begin_case($sformatf("owner's last WriteBackFull beat at quarantine cycle %0d: taken", off));
      else begin_case($sformatf("owner's last WriteBackFull beat at quarantine cycle +%0d: refused, OWNER_LOST", off));
      read_miss(NA, 12'h1, `MHN_OP_READ_UNIQUE, b, 7'd1, 6'd1, d1, `MHN_ST_UC);
      quar_cause(NA, c_q);
      req(NA, 12'hC1, `MHN_OP_WRITE_BACK_FULL, b, 0);
      tick(2);
      rsp_out(NA, 12'hC1, `MHN_RSP_COMP_DBID_RESP, `MHN_ST_I, 7'd61);
      beat_at(c_q + off - (taken ? 1 : 3), NA, 7'd61, `MHN_DAT_COPY_BACK_WR_DATA, d2, 0, `MHN_ST_UC_PD);
      beat_at(c_q + off, NA, 7'd61, `MHN_DAT_COPY_BACK_WR_DATA, d2, 1, `MHN_ST_UC_PD);
      quar_cause_end(NA, c_q);
      if (taken || both) begin
        axw(6'd1, b, d2);
        tick(2);
        bresp_in(6'd1);
      end
      if (!taken || both) begin
        axw(6'd2, b, '0, '1, 8'hFF);
        tick(2);
        bresp_in(6'd2);
      end
      quar_counts(c_q, taken ? 0 : 1, taken ? 0 : 1);
      end_case();
    endtask

    // X's AtomicStore ADD of 8 bytes at offset 8, operand valid at
    // c_q + off. Taken: performed and Comp OK. Refused: not performed, Comp
    // NDERR. With both set the played slice performs it and answers NDERR.
    task automatic quar_atomic_operand(int off, bit both = 0);
      bit [47:0] b = line_addr(quar_take_line++);
      bit [511:0] mem = pattern(2201);
      bit [511:0] sum = mem;
      bit taken = off < 0;
      int c_q;
      sum[127:64] = mem[127:64] + 64'd5;
      if (both) begin_case($sformatf("atomic operand at quarantine cycle %0d performed and answered NDERR", off),
                           "RESPERR");
      else if (taken) begin_case($sformatf("atomic operand at quarantine cycle %0d: taken, performed", off));
      else begin_case($sformatf("atomic operand at quarantine cycle +%0d: refused, Comp NDERR", off));
      quar_cause(NX, c_q);
      req(NX, 12'hC1, `MHN_OP_ATOMIC_STORE | `MHN_AOP_ADD, b + 8, 0, 1, 3'd3);
      tick(2);
      rsp_out(NX, 12'hC1, `MHN_RSP_DBID_RESP, 0, 7'd61);
      while (t_cyc < c_q + off) tick();
      dat_in(NX, 7'd61, `MHN_DAT_NON_COPY_BACK_WR_DATA, {448'd0, 64'd5, 64'd0}, 0, 64'hFF00, 0, 0, 0);
      quar_cause_end(NX, c_q);
      if (taken || both) begin
        ar(6'd3, b);
        tick(3);
        rdat(6'd3, mem);
        axw(6'd3, b, sum);
      end
      rsp_out(NX, 12'hC1, `MHN_RSP_COMP, `MHN_ST_I, 7'd61, taken && !both ? `MHN_ERR_OK : `MHN_ERR_NDERR);
      if (taken || both) begin
        tick(2);
        bresp_in(6'd3);
      end
      quar_counts(c_q, taken ? 0 : 1);
      end_case();
    endtask

    // A's CompAck of its ReadShared valid at c_q + off: taken, or refused as
    // QUARANTINED with the wait ended as received. With logged set the
    // played slice logs a taken CompAck as QUARANTINED.
    task automatic quar_compack(int off, bit logged = 0);
      bit [47:0] b = line_addr(quar_take_line++);
      bit taken = off < 0;
      int c_q;
      if (logged) begin_case($sformatf("CompAck at quarantine cycle %0d logged as QUARANTINED", off), "COUNTER");
      else if (taken) begin_case($sformatf("CompAck at quarantine cycle %0d: taken", off));
      else begin_case($sformatf("CompAck at quarantine cycle +%0d: refused, wait ended as received", off));
      quar_cause(NA, c_q);
      req(NA, 12'hC1, `MHN_OP_READ_SHARED, b, 1);
      tick(3);
      ar(6'd1, b);
      tick(4);
      rdat(6'd1, pattern(2301));
      cdata(NA, 12'hC1, 7'd61, `MHN_ST_UC, pattern(2301));
      while (t_cyc < c_q + off) tick();
      rsp_in(NA, 12'd61, `MHN_RSP_COMP_ACK);
      quar_cause_end(NA, c_q);
      quar_counts(c_q, taken && !logged ? 0 : 1);
      end_case();
    endtask

    // X's StashOnceSepUnique is pulled by B, and B's CompAck of the pull is
    // valid at c_q + off: taken, or refused with the pull wait ended as
    // received. Either way X then gets its StashDone. With logged set the
    // played slice logs a taken CompAck as QUARANTINED.
    task automatic quar_pull_compack(int off, bit logged = 0);
      bit [47:0] b = line_addr(quar_take_line++);
      bit [511:0] d = pattern(2801);
      bit taken = off < 0;
      int c_q;
      if (logged) begin_case($sformatf("pull CompAck at quarantine cycle %0d logged as QUARANTINED", off), "COUNTER");
      else if (taken) begin_case($sformatf("pull CompAck at quarantine cycle %0d: taken", off));
      else begin_case($sformatf("pull CompAck at quarantine cycle +%0d: refused, pull wait ended as received", off));
      quar_cause(NB, c_q);
      req(NX, 12'hC1, `MHN_OP_STASH_ONCE_SEP_UNIQUE, b, 0, 1, 6, MA_SNP, 1, NB, 1, 5'd3, 1, 8'h21);
      tick(2);
      rsp_out(NX, 12'hC1, `MHN_RSP_COMP, `MHN_ST_I, 7'd61);
      snp_out(NB, 7'd61, `MHN_SNP_STASH_UNIQUE, b, 0, 0, 5'd3, 1);
      tick(2);
      rsp_in(NB, 12'd61, `MHN_RSP_SNP_RESP, `MHN_ST_I, 3'b001, 12'h77);
      tick(2);
      ar(6'd1, b);
      tick(3);
      rdat(6'd1, d);
      cdata(NB, 12'h77, 7'd61, `MHN_ST_UC, d);
      while (t_cyc < c_q + off) tick();
      rsp_in(NB, 12'd61, `MHN_RSP_COMP_ACK);
      quar_cause_end(NB, c_q);
      rsp_out(NX, 12'hC1, `MHN_RSP_STASH_DONE, 0, 0, 0, 8'h21);
      quar_counts(c_q, taken && !logged ? 0 : 1);
      end_case();
    endtask

    // C, untrusted, owns the line and B's ReadShared snoops it. C's answer
    // (SnpResp SC, or SnpRespData SC_PD with the last beat) is valid at
    // c_q + off. Taken: B gets the line (C's dirty data is posted). Refused:
    // the answer counts as Resp I without data, so the line is posted
    // poisoned with OWNER_LOST and B gets it poisoned. With both set the
    // played slice takes the answer and then poisons the line for B.
    task automatic quar_snoop_answer(bit data, int off, bit both = 0);
      bit [47:0] b = line_addr(quar_take_line++);
      bit [511:0] d1 = pattern(2401);
      bit [511:0] d2 = pattern(2402);
      string what = data ? "last SnpRespData beat" : "SnpResp";
      bit taken = off < 0;
      int c_q;
      if (both) begin_case($sformatf("%s at quarantine cycle %0d taken, yet the line poisoned for B", what, off),
                           "POISON");
      else if (taken) begin_case($sformatf("%s at quarantine cycle %0d: taken", what, off));
      else begin_case($sformatf("%s at quarantine cycle +%0d: refused, owner's line poisoned", what, off));
      read_miss(NC, 12'h1, `MHN_OP_READ_UNIQUE, b, 7'd1, 6'd1, d1, `MHN_ST_UC);
      quar_cause(NC, c_q);
      req(NB, 12'hC1, `MHN_OP_READ_SHARED, b, 1);
      tick(3);
      snp_out(NC, 7'd61, `MHN_SNP_SHARED, b);
      if (data) begin
        beat_at(c_q + off - (taken ? 1 : 3), NC, 7'd61, `MHN_DAT_SNP_RESP_DATA, d2, 0, `MHN_ST_SC_PD);
        beat_at(c_q + off, NC, 7'd61, `MHN_DAT_SNP_RESP_DATA, d2, 1, `MHN_ST_SC_PD);
      end else begin
        while (t_cyc < c_q + off) tick();
        rsp_in(NC, 12'd61, `MHN_RSP_SNP_RESP, `MHN_ST_SC);
      end
      quar_cause_end(NC, c_q);
      if (taken && !both && data) begin
        axw(6'd2, b, d2);
        cdata(NB, 12'hC1, 7'd61, `MHN_ST_SC, d2);
        tick(1);
        bresp_in(6'd2);
      end else if (taken && !both) begin
        ar(6'd2, b);
        tick(3);
        rdat(6'd2, d1);
        cdata(NB, 12'hC1, 7'd61, `MHN_ST_SC, d1);
      end
      if (!taken || both) begin
        axw(6'd3, b, '0, '1, 8'hFF);
        cdata(NB, 12'hC1, 7'd61, `MHN_ST_SC, pattern(99), 8'hFF);
        tick(1);
        bresp_in(6'd3);
      end
      rsp_in(NB, 12'd61, `MHN_RSP_COMP_ACK);
      quar_counts(c_q, taken ? 0 : 1, taken ? 0 : 1);
      end_case();
    endtask

    // A, trusted, owns the line and B's ReadShared sends it SnpSharedFwd
    // before A's quarantine. The forward stays open, so A's SnpRespFwded
    // valid at c_q + off is taken with no QUARANTINED record. With logged
    // set the played slice logs it as QUARANTINED.
    task automatic quar_fwd_answer(int off, bit logged = 0);
      bit [47:0] b = line_addr(quar_take_line++);
      int c_q;
      if (logged) begin_case($sformatf("SnpRespFwded at quarantine cycle +%0d logged as QUARANTINED", off), "COUNTER");
      else begin_case($sformatf("SnpRespFwded at quarantine cycle +%0d to a forward sent before: taken", off));
      read_miss(NA, 12'h1, `MHN_OP_READ_UNIQUE, b, 7'd1, 6'd1, pattern(2501), `MHN_ST_UC);
      quar_cause(NA, c_q);
      req(NB, 12'hC1, `MHN_OP_READ_SHARED, b, 1);
      tick(3);
      snp_out(NA, 7'd61, `MHN_SNP_SHARED_FWD, b, NB, 12'hC1);
      while (t_cyc < c_q + off) tick();
      rsp_in(NA, 12'd61, `MHN_RSP_SNP_RESP_FWDED, `MHN_ST_SC, `MHN_ST_SC);
      rsp_in(NB, 12'd61, `MHN_RSP_COMP_ACK);
      quar_cause_end(NA, c_q);
      quar_counts(c_q, logged ? 1 : 0);
      end_case();
    endtask

    // C's snoop expires with a DAT beat of B valid at the deadline, which is
    // at the DAT head in the cycle after and holds the expiry back a cycle.
    // C's last WriteNoSnpFull beat valid in that cycle is shown in the
    // expiry cycle and taken: Comp OK, C's line written, no QUARANTINED
    // record. With logged set the played slice logs the beat as QUARANTINED.
    task automatic quar_uncertain_write_beat(bit logged);
      bit [47:0] a = line_addr(quar_take_line++);
      bit [47:0] b = line_addr(quar_take_line++);
      bit [47:0] e = line_addr(quar_take_line++);
      bit [511:0] d = pattern(2601);
      int c_snp;
      int c_q;
      if (logged) begin_case("last write beat after a DAT beat at the snoop deadline logged QUARANTINED", "COUNTER");
      else begin_case("last write beat after a DAT beat at the snoop deadline: taken");
      read_miss(NC, 12'h1, `MHN_OP_READ_UNIQUE, a, 7'd1, 6'd1, pattern(2602), `MHN_ST_UC);
      req(NA, 12'h3, `MHN_OP_READ_SHARED, a, 1);
      tick(2);
      c_snp = t_cyc;
      c_q = c_snp + 96 + 1;
      snp_out(NC, 7'd3, `MHN_SNP_SHARED, a);
      req(NC, 12'hC1, `MHN_OP_WRITE_NO_SNP_FULL, b, 0, 1, 6, 4'b0000, 0);
      req(NB, 12'h2, `MHN_OP_WRITE_NO_SNP_FULL, e, 0, 1, 6, 4'b0000, 0);
      while (t_cyc < c_q - 40) tick();
      rsp_out(NC, 12'hC1, `MHN_RSP_DBID_RESP, 0, 7'd61);
      rsp_out(NB, 12'h2, `MHN_RSP_DBID_RESP, 0, 7'd2);
      beat_at(c_q - 4, NC, 7'd61, `MHN_DAT_NON_COPY_BACK_WR_DATA, d, 0);
      beat_at(c_q - 2, NB, 7'd2, `MHN_DAT_NON_COPY_BACK_WR_DATA, d, 0);
      beat_at(c_q - 1, NB, 7'd2, `MHN_DAT_NON_COPY_BACK_WR_DATA, d, 1);
      beat_at(c_q, NC, 7'd61, `MHN_DAT_NON_COPY_BACK_WR_DATA, d, 1);
      axw(6'd2, e, d);
      rsp_out(NB, 12'h2, `MHN_RSP_COMP, `MHN_ST_I, 7'd2);
      axw(6'd4, b, d);
      rsp_out(NC, 12'hC1, `MHN_RSP_COMP, `MHN_ST_I, 7'd61);
      axw(6'd3, a, '0, '1, 8'hFF);
      cdata(NA, 12'h3, 7'd3, `MHN_ST_SC, pattern(99), 8'hFF);
      rsp_in(NA, 12'd3, `MHN_RSP_COMP_ACK);
      bresp_in(6'd2);
      bresp_in(6'd4);
      bresp_in(6'd3);
      while (t_cyc < c_q + 70) tick();
      apb_rd(`MHN_REG_CLASS_COUNT + 4 * `MHN_FC_UNEXP_DAT, 0);
      apb_rd(`MHN_REG_CLASS_COUNT + 4 * `MHN_FC_QUARANTINED, logged ? 1 : 0);
      end_case();
    endtask

    // A owns the line and X's MakeInvalid (or B's MakeUnique) sends it
    // SnpMakeInvalid. A's quarantine by another wait ends the pending snoop
    // (timed_out clear), or A never answers (set). The owner's data is
    // discarded either way: nothing is posted and no OWNER_LOST is logged.
    // With posted set the played slice posts the line poisoned.
    task automatic quar_make_snoop(bit make_unique, bit timed_out, bit posted = 0);
      bit [47:0] b = line_addr(quar_take_line++);
      bit [10:0] r = make_unique ? NB : NX;
      string what = make_unique ? "MakeUnique's" : "MakeInvalid's";
      string how = timed_out ? "timed out" : "ended by its quarantine";
      int c_snp;
      int c_q;
      what = {what, " SnpMakeInvalid to the owner ", how};
      if (posted) begin_case({what, ", line posted poisoned"}, "MEMORY_WRITE");
      else begin_case({what, ": nothing posted, no OWNER_LOST"});
      read_miss(NA, 12'h1, `MHN_OP_READ_UNIQUE, b, 7'd1, 6'd1, pattern(2701), `MHN_ST_UC);
      if (!timed_out) quar_cause(NA, c_q);
      req(r, 12'hC1, make_unique ? `MHN_OP_MAKE_UNIQUE : `MHN_OP_MAKE_INVALID, b, make_unique);
      tick(2);
      c_snp = t_cyc;
      if (timed_out) c_q = c_snp + 96 + 1;
      snp_out(NA, 7'd61, `MHN_SNP_MAKE_INVALID, b);
      if (!timed_out) quar_cause_end(NA, c_q);
      while (t_cyc <= c_q) tick();
      if (posted) begin
        axw(6'd3, b, '0, '1, 8'hFF);
        tick(1);
        bresp_in(6'd3);
      end
      rsp_out(r, 12'hC1, `MHN_RSP_COMP, make_unique ? `MHN_ST_UC : `MHN_ST_I, 7'd61);
      if (make_unique) rsp_in(NB, 12'd61, `MHN_RSP_COMP_ACK);
      while (t_cyc < c_q + 70) tick();
      apb_rd(`MHN_REG_CLASS_COUNT + 4 * `MHN_FC_OWNER_LOST, 0);
      end_case();
    endtask

    task automatic quar_take_cases();
      quar_write_beat(-2);
      quar_write_beat(-1);
      quar_write_beat(0);
      quar_write_beat(1);
      quar_write_beat(-1, 0, 1);
      quar_write_beat(-1, 1);
      quar_write_beat(0, 1);
      quar_split_beats();
      quar_split_beats(1);
      quar_lowered_timeout(-1);
      quar_lowered_timeout(0);
      quar_copyback_beat(-1);
      quar_copyback_beat(0);
      quar_copyback_beat(-1, 1);
      quar_atomic_operand(-1);
      quar_atomic_operand(0);
      quar_atomic_operand(-1, 1);
      quar_compack(-1);
      quar_compack(0);
      quar_compack(-1, 1);
      quar_pull_compack(-1);
      quar_pull_compack(0);
      quar_pull_compack(-1, 1);
      quar_snoop_answer(0, -1);
      quar_snoop_answer(0, 0);
      quar_snoop_answer(0, -1, 1);
      quar_snoop_answer(1, -1);
      quar_snoop_answer(1, 0);
      quar_snoop_answer(1, -1, 1);
      quar_fwd_answer(0);
      quar_fwd_answer(1);
      quar_fwd_answer(1, 1);
      quar_uncertain_write_beat(1);
      quar_uncertain_write_beat(0);
      quar_make_snoop(0, 0);
      quar_make_snoop(0, 1);
      quar_make_snoop(1, 0);
      quar_make_snoop(1, 1);
      quar_make_snoop(0, 0, 1);
    endtask
