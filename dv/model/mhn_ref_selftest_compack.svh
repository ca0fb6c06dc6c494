    // COMPACK PHASES
    // A owns the line and B's ReadShared (entry 2) sends A SnpSharedFwd. Each
    // case takes a line of its own.
    int compack_line = 72;

    task automatic fwd_to_owner(bit [47:0] a, bit [511:0] d, output int c_snp);
      read_miss(NA, 12'h1, `MHN_OP_READ_UNIQUE, a, 7'd1, 6'd1, d, `MHN_ST_UC);
      req(NB, 12'h2, `MHN_OP_READ_SHARED, a, 1);
      tick(2);
      c_snp = t_cyc;
      snp_out(NA, 7'd2, `MHN_SNP_SHARED_FWD, a, NB, 12'h2);
    endtask

    // B's CompAck to entry 2, valid d cycles after A's answer is in. A data
    // answer is in with its second beat.
    task automatic answer_and_ack(bit data, bit [4:0] op, bit [2:0] resp, bit [2:0] fwd, bit [511:0] line, int d,
                                  output int c_ans, output int c_ack);
      c_ans = t_cyc + (data ? 1 : 0) + (d < 0 ? -d : 0);
      c_ack = c_ans + d;
      while (t_cyc <= c_ans || t_cyc <= c_ack) begin
        if (t_cyc == c_ack) begin
          v.s_rsp_ack_flitv = 1;
          v.s_rsp_ack_flit  = rsp_flit(HOME, NB, 12'd2, `MHN_RSP_COMP_ACK);
        end
        if (!data && t_cyc == c_ans) begin
          v.s_rsp_snp_flitv = 1;
          v.s_rsp_snp_flit  = rsp_flit(HOME, NA, 12'd2, op, resp, 0, 0, fwd);
        end
        if (data && t_cyc >= c_ans - 1 && t_cyc <= c_ans) begin
          v.s_dat_flitv = 1;
          v.s_dat_flit  = dat_flit(HOME, NA, 12'd2, 4'(op), t_cyc == c_ans, line, resp, 0, '1, 0, 0, fwd);
        end
        tick();
      end
    endtask

    // UNEXP_RSP of B's CompAck, written four cycles after cycle c
    task automatic unexp_compack_record(bit [47:0] a, int c);
      apb_rd(`MHN_REG_LOG_W0, {a[47:38], 7'(`MHN_RSP_COMP_ACK), 7'd2, 1'b1, 2'd0, `MHN_FC_UNEXP_RSP});
      apb_rd(`MHN_REG_LOG_W1, {8'd0, 1'b1, NB, 12'h2});
      apb_rd(`MHN_REG_LOG_W2, a[37:6]);
      apb_rd(`MHN_REG_LOG_W3, c + 4);
      apb_wr(`MHN_REG_LOG_POP, 0);
    endtask

    // An entry fault of A, with B's request named
    task automatic owner_record(bit [47:0] a, int fc, int c, bit [6:0] op = `MHN_OP_READ_SHARED);
      apb_rd(`MHN_REG_LOG_W0, {a[47:38], op, 7'd2, 1'b1, 2'd0, 5'(fc)});
      apb_rd(`MHN_REG_LOG_W1, {8'd0, 1'b1, NA, 12'h2});
      apb_rd(`MHN_REG_LOG_W2, a[37:6]);
      apb_rd(`MHN_REG_LOG_W3, c);
      apb_wr(`MHN_REG_LOG_POP, 0);
    endtask

    // The log is read empty once every fault is past its window
    task automatic log_empty_after_window(bit checks);
      tick(80);
      apb_rd(`MHN_REG_LOG_STATUS, 0);
      if (checks) mdl.end_checks();
    endtask

    // CompAck in the cycle A's plain answer is in: taken. B gets nothing
    // more, and UNEXP_RSP is logged once the answer is checked. The played
    // slice may send B CompData (granted) or leave the record out (logged
    // clear).
    task automatic compack_at_plain_answer(bit data, bit granted = 0, bit logged = 1);
      bit [47:0] a = line_addr(compack_line++);
      bit [511:0] d = pattern(721);
      string what = data ? "the last beat of SnpRespData I" : "SnpResp SC";
      int c_snp;
      int c_ans;
      int c_ack;
      if (granted) begin_case({"CompAck with ", what, ", then CompData to B"}, "NOT_OUTSTANDING");
      else if (!logged) begin_case({"CompAck with ", what, " taken without a record"}, "LOG_MISSING");
      else begin_case({"CompAck with ", what, ": taken, UNEXP_RSP once the answer is checked"});
      fwd_to_owner(a, d, c_snp);
      tick(3);
      if (data) answer_and_ack(1, `MHN_DAT_SNP_RESP_DATA, `MHN_ST_I, 0, d, 0, c_ans, c_ack);
      else answer_and_ack(0, `MHN_RSP_SNP_RESP, `MHN_ST_SC, 0, d, 0, c_ans, c_ack);
      tick(2);
      if (granted) cdata(NB, 12'h2, 7'd2, `MHN_ST_SC, d);
      tick(6);
      if (logged) unexp_compack_record(a, c_ans);
      log_empty_after_window(!logged);
      end_case();
    endtask

    // CompAck in the cycle after A's plain answer: UNEXP_RSP, then B's
    // grant and its own CompAck. With taken set the played slice takes it
    // instead, with no record and no grant.
    task automatic compack_after_plain_answer(bit data, bit taken = 0, bit logged = 1);
      bit [47:0] a = line_addr(compack_line++);
      bit [511:0] d = pattern(731);
      string what = data ? "SnpRespData I" : "SnpResp SC";
      int c_snp;
      int c_ans;
      int c_ack;
      if (taken) begin_case({"CompAck the cycle after ", what, " taken without a grant"}, "PROGRESS");
      else if (!logged) begin_case({"CompAck the cycle after ", what, " refused without a record"}, "LOG_MISSING");
      else begin_case({"CompAck the cycle after ", what, ": UNEXP_RSP, then the grant"});
      fwd_to_owner(a, d, c_snp);
      tick(3);
      if (data) answer_and_ack(1, `MHN_DAT_SNP_RESP_DATA, `MHN_ST_I, 0, d, 1, c_ans, c_ack);
      else answer_and_ack(0, `MHN_RSP_SNP_RESP, `MHN_ST_SC, 0, d, 1, c_ans, c_ack);
      if (!taken) begin
        if (!data) begin
          ar(6'd2, a);
          tick(3);
          rdat(6'd2, d);
        end
        tick(2);
        cdata(NB, 12'h2, 7'd2, `MHN_ST_SC, d);
        tick(2);
        rsp_in(NB, 12'd2, `MHN_RSP_COMP_ACK);
      end
      tick(6);
      if (logged) unexp_compack_record(a, c_ack);
      log_empty_after_window(taken || !logged);
      end_case();
    endtask

    // CompAck 20 cycles before A's plain answer: taken, and UNEXP_RSP once
    // the answer is checked. The played slice may write the record before
    // the answer (early), send B CompData (granted) or leave the record out.
    task automatic compack_open_then_plain(bit early = 0, bit granted = 0, bit logged = 1);
      bit [47:0] a = line_addr(compack_line++);
      bit [511:0] d = pattern(741);
      int c_snp;
      int c_ans;
      int c_ack;
      if (early) begin_case("CompAck taken while the forward is open, logged before the answer", "LOG");
      else if (granted) begin_case("CompData after a CompAck taken while the forward was open", "NOT_OUTSTANDING");
      else if (!logged) begin_case("CompAck taken while the forward is open, plain answer, no record", "LOG_MISSING");
      else begin_case("CompAck taken while the forward is open, then a plain answer: UNEXP_RSP, nothing more");
      fwd_to_owner(a, d, c_snp);
      tick(2);
      answer_and_ack(0, `MHN_RSP_SNP_RESP, `MHN_ST_SC, 0, d, -20, c_ans, c_ack);
      tick(2);
      if (granted) cdata(NB, 12'h2, 7'd2, `MHN_ST_SC, d);
      tick(4);
      if (logged) unexp_compack_record(a, early ? c_ack : c_ans);
      log_empty_after_window(early || !logged);
      end_case();
    endtask

    // A forwards. A CompAck d cycles from the SnpRespFwded, before or after
    // it, is taken with no record. With logged set the played slice logs
    // UNEXP_RSP anyway.
    task automatic compack_around_fwded(int d, bit logged = 0);
      bit [47:0] a = line_addr(compack_line++);
      int c_snp;
      int c_ans;
      int c_ack;
      string when = d < 0 ? $sformatf("%0d cycles before", -d) : d == 0 ? "in the cycle of" :
          $sformatf("%0d cycles after", d);
      if (logged) begin_case({"CompAck ", when, " SnpRespFwded logged as UNEXP_RSP"}, "LOG");
      else begin_case({"CompAck ", when, " SnpRespFwded: taken, no record"});
      fwd_to_owner(a, pattern(751), c_snp);
      tick(3);
      answer_and_ack(0, `MHN_RSP_SNP_RESP_FWDED, `MHN_ST_SC, `MHN_ST_SC, '0, d, c_ans, c_ack);
      tick(6);
      if (logged) unexp_compack_record(a, c_ack);
      log_empty_after_window(logged);
      end_case();
    endtask

    // B's CompAck is taken while the snoop is open, and A answers SnpResp UC,
    // which SnpSharedFwd does not allow: DIRTY_CLAIM and OWNER_LOST, the line
    // posted poisoned, and no UNEXP_RSP (logged set breaks that).
    task automatic compack_open_then_bad_answer(bit logged = 0);
      bit [47:0] a = line_addr(compack_line++);
      int c_snp;
      int c_ans;
      int c_ack;
      if (logged) begin_case("CompAck taken while the forward is open, owner answer outside its set, UNEXP_RSP", "LOG");
      else begin_case("CompAck taken while the forward is open, owner answer outside its set: no UNEXP_RSP");
      fwd_to_owner(a, pattern(761), c_snp);
      tick(2);
      answer_and_ack(0, `MHN_RSP_SNP_RESP, `MHN_ST_UC, 0, '0, -10, c_ans, c_ack);
      axw(6'd3, a, '0, '1, 8'hFF);
      tick(2);
      bresp_in(6'd3);
      tick(2);
      apb_rd(`MHN_REG_LOG_W0, {a[47:38], 7'(`MHN_RSP_SNP_RESP), 7'd2, 1'b1, 2'd0, `MHN_FC_DIRTY_CLAIM});
      apb_rd(`MHN_REG_LOG_W1, {8'd0, 1'b1, NA, 12'h2});
      apb_rd(`MHN_REG_LOG_W2, a[37:6]);
      apb_rd(`MHN_REG_LOG_W3, c_ans + 2);
      apb_wr(`MHN_REG_LOG_POP, 0);
      owner_record(a, `MHN_FC_OWNER_LOST, c_ans + 3);
      if (logged) unexp_compack_record(a, c_ans);
      log_empty_after_window(logged);
      end_case();
    endtask

    // A never answers, and its snoop expires in cycle c_snp + 97. B's
    // CompAck valid in cycle c_snp + at is taken up to c_snp + 96 (B then
    // gets nothing) and UNEXP_RSP from c_snp + 97 (B then gets the poisoned
    // line). With wrong set the played slice logs UNEXP_RSP for a taken
    // CompAck, or leaves it out for a refused one.
    task automatic compack_fwd_timeout(int at, bit wrong = 0);
      bit [47:0] a = line_addr(compack_line++);
      bit refused = at > 96;
      int c_snp;
      int c_ack;
      if (wrong && refused)
        begin_case($sformatf("CompAck %0d cycles after the forwarding snoop refused without a record", at),
                   "LOG_MISSING");
      else if (wrong)
        begin_case($sformatf("CompAck %0d cycles after the forwarding snoop taken, yet UNEXP_RSP", at), "LOG");
      else if (refused)
        begin_case($sformatf("CompAck %0d cycles after the forwarding snoop, at its expiry: UNEXP_RSP, then the grant",
                             at));
      else begin_case($sformatf("CompAck %0d cycles after the forwarding snoop, before its expiry: taken", at));
      fwd_to_owner(a, pattern(771), c_snp);
      while (t_cyc < c_snp + at) tick();
      c_ack = t_cyc;
      rsp_in(NB, 12'd2, `MHN_RSP_COMP_ACK);
      while (t_cyc < c_snp + 99) tick();
      axw(6'd3, a, '0, '1, 8'hFF);
      if (refused) begin
        cdata(NB, 12'h2, 7'd2, `MHN_ST_SC, pattern(99), 8'hFF);
        rsp_in(NB, 12'd2, `MHN_RSP_COMP_ACK);
      end
      tick(2);
      bresp_in(6'd3);
      tick(2);
      owner_record(a, `MHN_FC_SNP_TIMEOUT, c_snp + 97 + 2);
      owner_record(a, `MHN_FC_OWNER_LOST, c_snp + 97 + 3);
      apb_rd(`MHN_REG_LOG_W0, {10'd0, 7'd0, 7'd0, 1'b0, 2'd0, `MHN_FC_QUARANTINE});
      apb_rd(`MHN_REG_LOG_W1, {8'd0, 1'b1, NA, 12'h0});
      apb_rd(`MHN_REG_LOG_W2, 0);
      apb_rd(`MHN_REG_LOG_W3, c_snp + 97 + 3);
      apb_wr(`MHN_REG_LOG_POP, 0);
      if (refused != wrong) unexp_compack_record(a, refused ? c_ack : c_snp + 97);
      log_empty_after_window(wrong);
      end_case();
    endtask

    // A forwards with SnpRespDataFwded I_PD, two cycles between its beats,
    // and the CompAck wait starts with the second beat. B's CompAck valid
    // COMPACK_TIMEOUT (64) cycles after it meets the wait. One cycle later
    // the wait has expired, and the played slice takes it all the same.
    task automatic compack_wait_after_datafwded(int after);
      bit [47:0] a = line_addr(compack_line++);
      bit [511:0] d = pattern(781);
      int c_snp;
      int c_last;
      if (after > 64) begin_case($sformatf("CompAck %0d cycles after the last SnpRespDataFwded beat taken", after),
                                 "LOG_MISSING");
      else begin_case($sformatf("CompAck %0d cycles after the last SnpRespDataFwded beat: taken", after));
      fwd_to_owner(a, pattern(782), c_snp);
      tick(3);
      dat_in(NA, 7'd2, `MHN_DAT_SNP_RESP_DATA_FWDED, d, `MHN_ST_I_PD, '1, 0, `MHN_ST_SC, 0);
      tick(2);
      c_last = t_cyc;
      dat_in(NA, 7'd2, `MHN_DAT_SNP_RESP_DATA_FWDED, d, `MHN_ST_I_PD, '1, 0, `MHN_ST_SC, 1);
      axw(6'd3, a, d);
      tick(2);
      bresp_in(6'd3);
      while (t_cyc < c_last + after) tick();
      rsp_in(NB, 12'd2, `MHN_RSP_COMP_ACK);
      log_empty_after_window(after > 64);
      end_case();
    endtask

    // DIRTY_CLAIM of A's answer, then OWNER_LOST
    task automatic bad_owner_records(bit [47:0] a, bit [6:0] op, int c);
      apb_rd(`MHN_REG_LOG_W0, {a[47:38], op, 7'd2, 1'b1, 2'd0, `MHN_FC_DIRTY_CLAIM});
      apb_rd(`MHN_REG_LOG_W1, {8'd0, 1'b1, NA, 12'h2});
      apb_rd(`MHN_REG_LOG_W2, a[37:6]);
      apb_rd(`MHN_REG_LOG_W3, c + 2);
      apb_wr(`MHN_REG_LOG_POP, 0);
      owner_record(a, `MHN_FC_OWNER_LOST, c + 3);
    endtask

    // SNP_TIMEOUT, OWNER_LOST and QUARANTINE of A for a snoop expiring in
    // cycle e
    task automatic timeout_records(bit [47:0] a, int e);
      owner_record(a, `MHN_FC_SNP_TIMEOUT, e + 2);
      owner_record(a, `MHN_FC_OWNER_LOST, e + 3);
      apb_rd(`MHN_REG_LOG_W0, {10'd0, 7'd0, 7'd0, 1'b0, 2'd0, `MHN_FC_QUARANTINE});
      apb_rd(`MHN_REG_LOG_W1, {8'd0, 1'b1, NA, 12'h0});
      apb_rd(`MHN_REG_LOG_W2, 0);
      apb_rd(`MHN_REG_LOG_W3, e + 3);
      apb_wr(`MHN_REG_LOG_POP, 0);
    endtask

    // A forwards with FwdState UC, which SnpSharedFwd does not allow:
    // DIRTY_CLAIM and OWNER_LOST, and the line is posted poisoned. The
    // answer still starts the CompAck wait, so B's CompAck a cycle later is
    // taken with no record and B gets nothing more. With logged set the
    // played slice logs UNEXP_RSP for it.
    task automatic compack_after_bad_fwded(bit data, bit logged = 0);
      bit [47:0] a = line_addr(compack_line++);
      string what = data ? "SnpRespDataFwded I_PD/UC" : "SnpRespFwded I/UC";
      int c_snp;
      int c_ans;
      int c_ack;
      if (logged) begin_case({"CompAck after ", what, " outside its set logged as UNEXP_RSP"}, "LOG");
      else begin_case({"CompAck after ", what, " outside its set: taken, DIRTY_CLAIM only"});
      fwd_to_owner(a, pattern(791), c_snp);
      tick(3);
      if (data)
        answer_and_ack(1, `MHN_DAT_SNP_RESP_DATA_FWDED, `MHN_ST_I_PD, `MHN_ST_UC, pattern(792), 1, c_ans, c_ack);
      else answer_and_ack(0, `MHN_RSP_SNP_RESP_FWDED, `MHN_ST_I, `MHN_ST_UC, '0, 1, c_ans, c_ack);
      axw(6'd3, a, '0, '1, 8'hFF);
      tick(2);
      bresp_in(6'd3);
      tick(2);
      if (data) bad_owner_records(a, {3'd0, `MHN_DAT_SNP_RESP_DATA_FWDED}, c_ans - 1);
      else bad_owner_records(a, 7'(`MHN_RSP_SNP_RESP_FWDED), c_ans);
      if (logged) unexp_compack_record(a, c_ack);
      log_empty_after_window(logged);
      end_case();
    endtask

    // QUARANTINED of A's late data beat valid in cycle c, naming no entry
    task automatic late_beat_record(bit [3:0] op, int c);
      apb_rd(`MHN_REG_LOG_W0, {10'd0, 7'(op), 7'd0, 1'b0, 2'd0, `MHN_FC_QUARANTINED});
      apb_rd(`MHN_REG_LOG_W1, {8'd0, 1'b1, NA, 12'h2});
      apb_rd(`MHN_REG_LOG_W2, 0);
      apb_rd(`MHN_REG_LOG_W3, c + 5);
      apb_wr(`MHN_REG_LOG_POP, 0);
    endtask

    // A's data answer has its first beat at the deadline (c_snp + 96) and
    // its last a cycle late. The first beat waits at the DAT input head in
    // c_snp + 97, so the played slice's expiry is c_snp + 98. The snoop
    // times out and the late beat is logged as QUARANTINED, yet the answer
    // is in with it: a plain one ends the phase in c_snp + 97, and a
    // forwarded one starts the CompAck wait. B's CompAck valid in
    // c_snp + at is taken with no UNEXP_RSP, and B gets nothing more. With
    // logged set the played slice logs UNEXP_RSP. With unlogged set it
    // leaves the late beat's record out.
    task automatic compack_late_answer(bit fwd, int at, bit logged = 0, bit unlogged = 0);
      bit [47:0] a = line_addr(compack_line++);
      bit [3:0] op = fwd ? `MHN_DAT_SNP_RESP_DATA_FWDED : `MHN_DAT_SNP_RESP_DATA;
      bit [2:0] resp = fwd ? `MHN_ST_I_PD : `MHN_ST_I;
      bit [2:0] fwd_state = fwd ? `MHN_ST_SC : `MHN_ST_I;
      string what = fwd ? "SnpRespDataFwded I_PD/SC" : "SnpRespData I";
      int c_snp;
      if (logged) begin_case($sformatf("CompAck %0d cycles after the snoop, late %s, logged", at, what), "LOG");
      else if (unlogged) begin
        only_kind = 1;
        begin_case($sformatf("Late last beat of %s not logged as QUARANTINED", what), "LOG_MISSING");
      end
      else begin_case($sformatf("CompAck %0d cycles after the snoop, with a late %s: taken", at, what));
      fwd_to_owner(a, pattern(801), c_snp);
      while (t_cyc < c_snp + 96) tick();
      while (t_cyc <= c_snp + 97 || t_cyc <= c_snp + at) begin
        if (t_cyc <= c_snp + 97) begin
          v.s_dat_flitv = 1;
          v.s_dat_flit  = dat_flit(HOME, NA, 12'd2, op, t_cyc == c_snp + 97, pattern(802), resp, 0, '1, 0, 0,
                                   fwd_state);
        end
        if (t_cyc == c_snp + at) begin
          v.s_rsp_ack_flitv = 1;
          v.s_rsp_ack_flit  = rsp_flit(HOME, NB, 12'd2, `MHN_RSP_COMP_ACK);
        end
        tick();
      end
      axw(6'd3, a, '0, '1, 8'hFF);
      tick(2);
      bresp_in(6'd3);
      tick(2);
      timeout_records(a, c_snp + 98);
      if (!unlogged) late_beat_record(op, c_snp + 97);
      if (logged) unexp_compack_record(a, c_snp + at);
      log_empty_after_window(logged || unlogged);
      end_case();
    endtask

    // A's answer goes on the snoop-response lane without a link credit, so
    // the played slice drops it and the snoop expires in c_snp + 97. The
    // answer is in all the same. After SnpResp SC in c_snp + 10, B's
    // CompAck a cycle later is UNEXP_RSP, and B gets the poisoned line.
    // After SnpRespFwded SC/SC in c_snp + 60 the CompAck wait runs, so B's
    // CompAck in c_snp + 97 is taken and B gets nothing more. The checker
    // must flag the missing credit and nothing else.
    task automatic compack_uncredited_answer(bit fwd);
      bit [47:0] a = line_addr(compack_line++);
      int c_ans;
      int c_ack;
      int c_snp;
      snp_lane_credits = 0;
      only_kind = 1;
      if (fwd) begin_case("CompAck after SnpRespFwded without a link credit: taken, nothing more", "STIMULUS");
      else begin_case("CompAck after SnpResp without a link credit: UNEXP_RSP, then the poisoned line", "STIMULUS");
      fwd_to_owner(a, pattern(811), c_snp);
      while (t_cyc < c_snp + (fwd ? 60 : 10)) tick();
      drop_snp = 1;
      if (fwd) answer_and_ack(0, `MHN_RSP_SNP_RESP_FWDED, `MHN_ST_SC, `MHN_ST_SC, '0, 37, c_ans, c_ack);
      else answer_and_ack(0, `MHN_RSP_SNP_RESP, `MHN_ST_SC, 0, '0, 1, c_ans, c_ack);
      drop_snp = 0;
      while (t_cyc < c_snp + 99) tick();
      axw(6'd3, a, '0, '1, 8'hFF);
      if (!fwd) begin
        cdata(NB, 12'h2, 7'd2, `MHN_ST_SC, '0, 8'hFF);
        rsp_in(NB, 12'd2, `MHN_RSP_COMP_ACK);
      end
      tick(2);
      bresp_in(6'd3);
      tick(2);
      if (!fwd) unexp_compack_record(a, c_ack);
      timeout_records(a, c_snp + 97);
      log_empty_after_window(1);
      end_case();
    endtask

    // The first beat of the grant has left, so the CompAck is UNEXP_RSP
    task automatic case_compack_between_beats();
      bit [47:0] a = line_addr(63);
      bit [511:0] d = pattern(631);
      int c_snp;
      int c;
      begin_case("CompAck between the grant's beats after the owner's plain answer: UNEXP_RSP");
      fwd_to_owner(a, d, c_snp);
      tick(2);
      rsp_in(NA, 12'd2, `MHN_RSP_SNP_RESP, `MHN_ST_SC);
      ar(6'd2, a);
      tick(3);
      rdat(6'd2, d);
      v.m_dat_flitv = 1;
      v.m_dat_flit = dat_flit(NB, HOME, 12'h2, `MHN_DAT_COMP_DATA, 1'b0, d, `MHN_ST_SC, 7'd2, '1, 0, 0, 0, HOME);
      c = t_cyc;
      rsp_in(NB, 12'd2, `MHN_RSP_COMP_ACK);
      v.m_dat_flitv = 1;
      v.m_dat_flit = dat_flit(NB, HOME, 12'h2, `MHN_DAT_COMP_DATA, 1'b1, d, `MHN_ST_SC, 7'd2, '1, 0, 0, 0, HOME);
      tick();
      tick(2);
      rsp_in(NB, 12'd2, `MHN_RSP_COMP_ACK);
      tick(4);
      unexp_compack_record(a, c);
      apb_rd(`MHN_REG_LOG_STATUS, 0);
      end_case();
    endtask

    task automatic compack_phase_cases();
      compack_at_plain_answer(0);
      compack_at_plain_answer(1);
      compack_at_plain_answer(0, 1);
      compack_at_plain_answer(1, 0, 0);
      compack_after_plain_answer(0);
      compack_after_plain_answer(1);
      compack_after_plain_answer(0, 1, 0);
      compack_after_plain_answer(1, 0, 0);
      compack_open_then_plain();
      compack_open_then_plain(1);
      compack_open_then_plain(0, 1);
      compack_open_then_plain(0, 0, 0);
      compack_around_fwded(-5);
      compack_around_fwded(0);
      compack_around_fwded(1);
      compack_around_fwded(-5, 1);
      compack_open_then_bad_answer();
      compack_open_then_bad_answer(1);
      compack_fwd_timeout(96);
      compack_fwd_timeout(97);
      compack_fwd_timeout(96, 1);
      compack_fwd_timeout(97, 1);
      compack_after_bad_fwded(0);
      compack_after_bad_fwded(1);
      compack_after_bad_fwded(0, 1);
      compack_late_answer(0, 97);
      compack_late_answer(1, 98);
      compack_late_answer(0, 97, 1);
      compack_late_answer(0, 97, 0, 1);
      compack_late_answer(1, 98, 0, 1);
      compack_uncredited_answer(0);
      compack_uncredited_answer(1);
      compack_wait_after_datafwded(64);
      compack_wait_after_datafwded(65);
      case_compack_between_beats();
    endtask
