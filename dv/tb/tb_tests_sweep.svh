  // timing_point_[k<n>_][long_|max_][b<n>_]<s><fff>[_<s><fff>]: a notch at each frequency, s is m or p, fff
  // in 1/1000 cycle per sample; k1 to k3 set the contraction, long the 2,240-symbol bursts, max the same
  // bursts in 2,560-symbol plan entries and b1 to b7 the bursts a carrier (8 without it), all taken from
  // the case
  localparam string SWEEP_PREFIX = "timing_point_";

  function automatic bit sweep_frequencies(input string name, output real freqs[$]);
    int    pos;
    int    value;
    string digits;
    freqs.delete();
    if (name.len() <= SWEEP_PREFIX.len() || name.substr(0, SWEEP_PREFIX.len() - 1) != SWEEP_PREFIX)
      return 1'b0;
    pos = SWEEP_PREFIX.len();
    if (pos + 2 < name.len() && name[pos] == "k" && name[pos+1] >= "1" && name[pos+1] <= "3"
        && name[pos+2] == "_")
      pos += 3;
    if (pos + 4 < name.len() && name.substr(pos, pos + 4) == "long_") pos += 5;
    else if (pos + 3 < name.len() && name.substr(pos, pos + 3) == "max_") pos += 4;
    if (pos + 2 < name.len() && name[pos] == "b" && name[pos+1] >= "1" && name[pos+1] <= "7"
        && name[pos+2] == "_")
      pos += 3;
    while (pos + 3 < name.len()) begin
      digits = name.substr(pos + 1, pos + 3);
      if (name[pos] != "m" && name[pos] != "p") return 1'b0;
      if (pos + 4 < name.len() && name[pos+4] != "_") return 1'b0;
      foreach (digits[k]) if (digits[k] < "0" || digits[k] > "9") return 1'b0;
      value = digits.atoi();
      freqs.push_back((name[pos] == "m" ? -1.0 : 1.0) * real'(value) / 1000.0);
      pos += 5;
    end
    return freqs.size() > 0 && freqs.size() <= 2 && pos == name.len() + 1;
  endfunction

  // mean reported minus true offset per notch frequency, with its standard error and slips
  task automatic test_timing_point(input string name, input real freqs[$]);
    real target;
    real err;
    real sum;
    real sum2;
    real mean;
    real sd;
    real se;
    int  n;
    int  n_slips;
    int  n_crc;
    int  idx;
    bit  met;
    target = 0.01;
    perf_traffic(name, 100, 600_000, 1'b1);

    foreach (freqs[g]) begin
      sum = 0.0;
      sum2 = 0.0;
      n = 0;
      n_slips = 0;
      n_crc = 0;
      foreach (plan_list[k]) begin
        idx = plan_list[k].plan_idx;
        if (perf_expect[k].group != g || !perf_toff.exists(idx)) continue;
        if (perf_status[idx] != ST_DECODED && perf_status[idx] != ST_CRC_FAIL) continue;
        err = real'(perf_toff[idx] - perf_expect[k].truth) / 4096.0;
        sum += err;
        sum2 += err * err;
        n++;
        // half a symbol off means the strobe left its symbol during the window
        if (err >= 0.5 || err <= -0.5) n_slips++;
        if (perf_status[idx] == ST_CRC_FAIL) n_crc++;
      end
      if (n < 2) begin
        error($sformatf("notch at %.3f: %0d bursts with a timing offset", freqs[g], n));
        $display("  timing point %.3f bursts %0d mean nan se nan sd nan slips %0d crc %0d miss", freqs[g], n,
                 n_slips, n_crc);
        continue;
      end

      mean = sum / n;
      sd   = ((sum2 - n * mean * mean) / (n - 1)) ** 0.5;
      se   = sd / (real'(n) ** 0.5);
      met  = n >= 100 && mean < target && mean > -target && se < target / 3.0;
      $display("  timing point %.3f bursts %0d mean %.5f se %.5f sd %.5f slips %0d crc %0d %s", freqs[g], n, mean,
               se, sd, n_slips, n_crc, met ? "met" : "miss");
      check(n >= 100, $sformatf("notch at %.3f: %0d bursts, 100 needed", freqs[g], n));
      check(mean < target && mean > -target,
            $sformatf("notch at %.3f: timing bias %.5f symbol, target under %.2f", freqs[g], mean, target));
      check(se < target / 3.0,
            $sformatf("notch at %.3f: standard error %.5f symbol, must be under a third of the target",
                      freqs[g], se));
    end
  endtask

  initial begin
    real freqs[$];
    wait (test_started);
    if (sweep_frequencies(test_name, freqs)) begin
      test_claimed = 1'b1;
      test_timing_point(test_name, freqs);
      test_done = 1'b1;
    end
  end

  // header esn0 by plan index
  int               sweep_esn0[int];
  logic [AXO_W-1:0] sweep_hbeat[HDR_BEATS];
  int               sweep_hcount = 0;

  always @(posedge clk) begin
    if (rst_n === 1'b1 && sw_tvalid === 1'b1 && sw_tready === 1'b1 && sw_tuser[0] === 1'b1) begin
      sweep_hbeat[sweep_hcount] = sw_tdata;
      if (sweep_hcount == HDR_BEATS - 1) begin
        sweep_esn0[int'(sweep_hbeat[0][15:8])] = int'($signed(sweep_hbeat[2][39:32]));
        sweep_hcount = 0;
      end else begin
        sweep_hcount++;
      end
    end
  end

  // reported against sent Es/N0 for bursts that start anywhere within a sample
  localparam int ESN0_SETTINGS = 4;
  localparam int ESN0_POINTS = 7;
  localparam real ESN0_MEAN_LIMIT = 1.0;
  localparam int ESN0_MEAN_TOP = 20;
  localparam real ESN0_FLOOR = 22.0;
  localparam int ESN0_RESULT_FROM = 5;

  task automatic test_esn0_accuracy();
    string setting_names[ESN0_SETTINGS] = '{"qpsk np 1", "8psk np 1", "16apsk np 1", "16apsk np 0"};
    real   err;
    real   sum[int];
    real   sum2[int];
    real   worst[int];
    real   lowest[int];
    int    count[int];
    int    missed[int];
    int    idx;
    int    group;
    int    setting;
    int    level;
    real   mean;
    real   rms;
    sweep_esn0.delete();
    perf_traffic("esn0_accuracy", 100, 600_000, 1'b0);

    foreach (plan_list[k]) begin
      idx   = plan_list[k].plan_idx;
      group = perf_expect[k].group;
      if (!count.exists(group)) begin
        count[group] = 0;
        missed[group] = 0;
        sum[group] = 0.0;
        sum2[group] = 0.0;
        worst[group] = 0.0;
        lowest[group] = 1000.0;
      end
      if (!perf_status.exists(idx) || !sweep_esn0.exists(idx) ||
          (perf_status[idx] != ST_DECODED && perf_status[idx] != ST_CRC_FAIL)) begin
        missed[group]++;
        continue;
      end
      err = real'(sweep_esn0[idx]) / 4.0 - real'(group % 100);
      sum[group] += err;
      sum2[group] += err * err;
      if ((err < 0.0 ? -err : err) > worst[group]) worst[group] = err < 0.0 ? -err : err;
      if (real'(sweep_esn0[idx]) / 4.0 < lowest[group]) lowest[group] = real'(sweep_esn0[idx]) / 4.0;
      count[group]++;
    end

    check(count.size() == ESN0_SETTINGS * ESN0_POINTS,
          $sformatf("%0d Es/N0 points in the case, %0d expected", count.size(), ESN0_SETTINGS * ESN0_POINTS));
    foreach (count[g]) begin
      setting = g / 100;
      level  = g % 100;
      if (setting >= ESN0_SETTINGS || level % 5 != 0 || level / 5 >= ESN0_POINTS) begin
        error($sformatf("Es/N0 group %0d outside the table", g));
        continue;
      end
      if (level >= ESN0_RESULT_FROM)
        check(missed[g] == 0, $sformatf("%s at %0d dB: %0d bursts without a result", setting_names[setting], level,
                                        missed[g]));
      if (count[g] == 0) begin
        error($sformatf("%s at %0d dB: no burst with an estimate", setting_names[setting], level));
        continue;
      end
      mean = sum[g] / count[g];
      rms  = (sum2[g] / count[g]) ** 0.5;
      $display("  esn0 %-12s at %2d dB: %0d bursts, %0d without a result, mean error %6.2f dB, rms %5.2f dB, largest %5.2f dB, lowest %6.2f dB",
               setting_names[setting], level, count[g], missed[g], mean, rms, worst[g], lowest[g]);

      // 8-bit samples cap the estimate above 20 dB
      if (level <= ESN0_MEAN_TOP)
        check(mean <= ESN0_MEAN_LIMIT && mean >= -ESN0_MEAN_LIMIT,
              $sformatf("%s at %0d dB: mean esn0 error %.2f dB, limit %.1f", setting_names[setting], level, mean,
                        ESN0_MEAN_LIMIT));
      else
        check(mean + real'(level) >= ESN0_FLOOR,
              $sformatf("%s at %0d dB: mean esn0 %.2f dB, floor %.1f", setting_names[setting], level,
                        mean + real'(level), ESN0_FLOOR));
    end
  endtask

  initial begin
    wait (test_started);
    if (test_name == "esn0_accuracy") begin
      test_claimed = 1'b1;
      test_esn0_accuracy();
      test_done = 1'b1;
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "notch_chirp_weak") begin
      test_claimed = 1'b1;
      perf_traffic("notch_chirp_weak", 60, 300_000, 1'b1);
      test_done = 1'b1;
    end
  end
