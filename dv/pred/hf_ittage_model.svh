  // ---------------------------------------------------------------
  // ITTAGE

  localparam int IttRows = 256;

  class hf_ittage_read;
    va_t pc;
    int unsigned rows[IttSize];
    bit [8:0] tags[IttSize];
    bit rd_valid[IttSize];
    bit [8:0] rd_tag[IttSize];
    bit [1:0] rd_conf[IttSize];
    bit rd_u[IttSize];
    va_t rd_target[IttSize];
    va_t base;
    int provider;
    int alternate;
    bit hit;
    va_t target;
    va_t alt_target;
    bit [159:0] meta;
  endclass

  class hf_ittage_model;
    bit valid[IttSize][IttRows];
    bit [8:0] tag[IttSize][IttRows];
    bit [1:0] conf[IttSize][IttRows];
    bit u[IttSize][IttRows];
    va_t target[IttSize][IttRows];
    int unsigned fail_count;
    int unsigned allocations;
    int unsigned resets_of_u;

    function new();
      reset();
    endfunction

    function void reset();
      for (int i = 0; i < IttTables; i++)
      for (int r = 0; r < IttRows; r++) begin
        valid[i][r] = 0;
        u[i][r] = 0;
        tag[i][r] = '0;
        conf[i][r] = '0;
        target[i][r] = '0;
      end
      fail_count = 0;
    endfunction

    // table i of the port at [25*i +: 25] as {index fold G8, tag fold G9, tag fold G8}
    function hf_ittage_read predict(va_t pc, bit [IttSize*25-1:0] folds, va_t base);
      hf_ittage_read r = new();
      bit [VaW-6:0] b = pc[VaW-1:5];
      r.pc = pc;
      r.base = base;
      r.provider = -1;
      r.alternate = -1;
      for (int i = 0; i < IttTables; i++) begin
        bit [24:0] f = folds[25*i+:25];
        bit [7:0] g8 = f[24:17];
        bit [8:0] g9 = f[16:8];
        bit [9:0] wide;
        r.rows[i] = b[7:0] ^ b[15:8] ^ g8;
        wide = {1'b0, b[8:0]} ^ {1'b0, g9} ^ {1'b0, f[7:0], 1'b0};
        r.tags[i] = wide[8:0];
        r.rd_valid[i] = valid[i][r.rows[i]];
        r.rd_tag[i] = tag[i][r.rows[i]];
        r.rd_conf[i] = conf[i][r.rows[i]];
        r.rd_u[i] = u[i][r.rows[i]];
        r.rd_target[i] = target[i][r.rows[i]];
      end
      for (int i = IttTables - 1; i >= 0; i--)
      if (r.rd_valid[i] && r.rd_tag[i] == r.tags[i]) begin
        if (r.provider < 0) r.provider = i;
        else if (r.alternate < 0) r.alternate = i;
      end
      r.hit = r.provider >= 0;
      r.target = r.hit ? r.rd_target[r.provider] : base;
      r.alt_target = r.alternate >= 0 ? r.rd_target[r.alternate] : base;
      return r;
    endfunction

    function void write(hf_ittage_read r, int i, bit [8:0] new_tag, bit [1:0] new_conf, bit new_u,
                        va_t new_target);
      valid[i][r.rows[i]] = 1;
      tag[i][r.rows[i]] = new_tag;
      conf[i][r.rows[i]] = new_conf;
      u[i][r.rows[i]] = new_u;
      target[i][r.rows[i]] = {new_target[VaW-1:1], 1'b0};
    endfunction

    // returns 1 when the update cleared every u bit
    function bit update(hf_ittage_read r, va_t final_target);
      int p = r.provider;
      bit right = r.target[VaW-1:1] == final_target[VaW-1:1];
      bit clear_all = 0;
      if (p >= 0) begin
        bit new_u = r.rd_u[p];
        bit [1:0] new_conf = r.rd_conf[p];
        va_t new_target = r.rd_target[p];
        if (r.alt_target[VaW-1:1] != r.rd_target[p][VaW-1:1]) new_u = right;
        if (right) begin
          if (new_conf != 3) new_conf++;
        end else if (new_conf != 0) new_conf--;
        else new_target = final_target;
        write(r, p, r.rd_tag[p], new_conf, new_u, new_target);
      end
      if (!right && p != IttTables - 1) begin
        int chosen = -1;
        for (int i = p + 1; i < IttTables; i++)
        if (!r.rd_u[i]) begin
          chosen = i;
          break;
        end
        if (chosen >= 0) begin
          write(r, chosen, r.tags[chosen], 2'd0, 1'b0, final_target);
          if (fail_count > 0) fail_count--;
          allocations++;
        end else begin
          for (int i = p + 1; i < IttTables; i++) begin
            if (r.rd_valid[i]) write(r, i, r.rd_tag[i], r.rd_conf[i], 1'b0, r.rd_target[i]);
            else u[i][r.rows[i]] = 0;
          end
          fail_count++;
          if (fail_count >= 255) begin
            for (int i = 0; i < IttTables; i++) for (int row = 0; row < IttRows; row++) u[i][row] = 0;
            fail_count = 0;
            clear_all = 1;
            resets_of_u++;
          end
        end
      end
      return clear_all;
    endfunction
  endclass
