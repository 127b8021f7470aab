// Unit testbench for vrx_regs

module tb_vrx_regs #(
    parameter int NUM_CHANNELS = 8,
    parameter int MAX_SF = 12,
    parameter int SEED = 1,
    parameter int RANDOM_CYCLES = 40000
);

  localparam int NC = NUM_CHANNELS;
  localparam int EVENT_KINDS = 12;
  localparam int COUNTERS = 11;
  localparam int KIND_OVERFLOW = 11;
  localparam int KIND_ABSENT = 12;
  localparam int KIND_FFT_OWNED = 13;
  localparam int CREDITS = 256;
  localparam int CTL_ROOM = 64;
  localparam int WATCHDOG_CYCLES = 400000;

  localparam logic [1:0] BURST_META = 2'd0;
  localparam logic [1:0] BURST_LLR = 2'd1;
  localparam logic [1:0] BURST_EQ = 2'd2;
  localparam logic [1:0] BURST_END = 2'd3;

  localparam logic [31:0] ID_VALUE = 32'h5652_5801;
  localparam logic [31:0] IRQ_MASK = (NC == 8) ? 32'hFFFF_FFFF : ((32'd1 << (4 * NC)) - 32'd1);

  // Header map, generated from the C header
  `include "vrx_regs_map.svh"

  // Clock, reset and cycle count
  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic rst_n = 1'b0;
  logic rst_n_next = 1'b0;
  longint cycle_count = 0;
  int errors = 0;

  // DUT ports
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  logic m_axis_tvalid;
  logic m_axis_tready = 1'b0;
  logic [63:0] m_axis_tdata;
  logic [7:0] m_axis_tkeep;
  logic m_axis_tlast;
  logic [2:0] m_axis_tid;
  logic [1:0] m_axis_tuser;
  logic fifo_pop;

  logic s_llr_valid = 1'b0;
  logic s_llr_ready;
  logic [63:0] s_llr_data = '0;
  logic [7:0] s_llr_keep = '0;
  logic s_llr_last = 1'b0;
  logic [2:0] s_llr_ch = '0;
  logic [1:0] s_llr_type = '0;
  logic s_ctl_valid = 1'b0;
  logic s_ctl_ready;
  logic [63:0] s_ctl_data = '0;
  logic s_ctl_last = 1'b0;
  logic [2:0] s_ctl_ch = '0;
  logic [1:0] s_ctl_type = '0;

  logic [NC-1:0] cfg_enable;
  logic [4*NC-1:0] cfg_sf;
  logic [2*NC-1:0] cfg_bw;
  logic [NC-1:0] cfg_eq_capture;
  logic [2*NC-1:0] cfg_det_log2k;
  logic [3*NC-1:0] cfg_cap_k;
  logic [12*NC-1:0] cfg_s1;
  logic [12*NC-1:0] cfg_s2;
  logic [12*NC-1:0] cfg_par_thr;
  logic [12*NC-1:0] cfg_cap_thr;
  logic [32*NC-1:0] cfg_nco_freq;
  logic [16*NC-1:0] cfg_gain;
  logic [5*NC-1:0] cfg_llr_shift;
  logic [15:0] cfg_tick_cycles;
  logic [63:0] timestamp;

  logic [NC-1:0] ev[EVENT_KINDS];
  logic ev_absent = 1'b0;
  logic fft_owned = 1'b0;
  logic [3*NC-1:0] ch_state = '0;
  logic [NC-1:0] ch_pending = '0;
  logic st_valid = 1'b0;
  logic [2:0] st_ch = '0;
  logic [25:0] st_header = '0;
  logic [19:0] st_freq = '0;
  logic [19:0] st_time = '0;
  logic [15:0] st_rssi = '0;
  logic [15:0] st_snr = '0;
  logic st_end_valid = 1'b0;
  logic [2:0] st_end_ch = '0;
  logic [7:0] st_end_status = '0;

  initial begin
    for (int kind = 0; kind < EVENT_KINDS; kind++) ev[kind] = '0;
  end

  vrx_regs #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .MAX_SF      (MAX_SF)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_apb_psel     (psel),
      .s_apb_penable  (penable),
      .s_apb_pwrite   (pwrite),
      .s_apb_paddr    (paddr),
      .s_apb_pwdata   (pwdata),
      .s_apb_pstrb    (pstrb),
      .s_apb_pprot    (pprot),
      .s_apb_prdata   (prdata),
      .s_apb_pready   (pready),
      .s_apb_pslverr  (pslverr),
      .irq            (irq),
      .m_axis_tvalid  (m_axis_tvalid),
      .m_axis_tready  (m_axis_tready),
      .m_axis_tdata   (m_axis_tdata),
      .m_axis_tkeep   (m_axis_tkeep),
      .m_axis_tlast   (m_axis_tlast),
      .m_axis_tid     (m_axis_tid),
      .m_axis_tuser   (m_axis_tuser),
      .s_llr_valid    (s_llr_valid),
      .s_llr_ready    (s_llr_ready),
      .s_llr_data     (s_llr_data),
      .s_llr_keep     (s_llr_keep),
      .s_llr_last     (s_llr_last),
      .s_llr_ch       (s_llr_ch),
      .s_llr_type     (s_llr_type),
      .s_ctl_valid    (s_ctl_valid),
      .s_ctl_ready    (s_ctl_ready),
      .s_ctl_data     (s_ctl_data),
      .s_ctl_last     (s_ctl_last),
      .s_ctl_ch       (s_ctl_ch),
      .s_ctl_type     (s_ctl_type),
      .fifo_pop       (fifo_pop),
      .cfg_enable     (cfg_enable),
      .cfg_sf         (cfg_sf),
      .cfg_bw         (cfg_bw),
      .cfg_eq_capture (cfg_eq_capture),
      .cfg_det_log2k  (cfg_det_log2k),
      .cfg_cap_k      (cfg_cap_k),
      .cfg_s1         (cfg_s1),
      .cfg_s2         (cfg_s2),
      .cfg_par_thr    (cfg_par_thr),
      .cfg_cap_thr    (cfg_cap_thr),
      .cfg_nco_freq   (cfg_nco_freq),
      .cfg_gain       (cfg_gain),
      .cfg_llr_shift  (cfg_llr_shift),
      .cfg_tick_cycles(cfg_tick_cycles),
      .timestamp      (timestamp),
      .ev_dropped     (ev[8]),
      .ev_saturated   (ev[9]),
      .ev_absent      (ev_absent),
      .ev_search_skip (ev[7]),
      .ev_overflow    (ev[KIND_OVERFLOW]),
      .ev_detect      (ev[0]),
      .ev_sync_fail   (ev[1]),
      .ev_header_error(ev[2]),
      .ev_packet      (ev[3]),
      .ev_capture     (ev[4]),
      .ev_end_overflow(ev[5]),
      .ev_end_overrun (ev[6]),
      .ev_packet_end  (ev[10]),
      .fft_owned      (fft_owned),
      .ch_state       (ch_state),
      .ch_pending     (ch_pending),
      .st_valid       (st_valid),
      .st_ch          (st_ch),
      .st_header      (st_header),
      .st_freq        (st_freq),
      .st_time        (st_time),
      .st_rssi        (st_rssi),
      .st_snr         (st_snr),
      .st_end_valid   (st_end_valid),
      .st_end_ch      (st_end_ch),
      .st_end_status  (st_end_status)
  );

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle_count, message);
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus driver
  // Every input changes right after a rising edge, from values that the tasks
  // and sources set at the falling edge before.

  logic apb_psel_next = 1'b0;
  logic apb_penable_next = 1'b0;
  logic apb_pwrite_next = 1'b0;
  logic [11:0] apb_paddr_next = '0;
  logic [31:0] apb_pwdata_next = '0;
  logic [3:0] apb_pstrb_next = '0;

  logic [NC-1:0] directed_ev[EVENT_KINDS + 2];
  int event_percent = 0;
  int status_percent = 0;
  int ready_percent = 100;

  logic ctl_valid_next = 1'b0;
  logic [63:0] ctl_data_next = '0;
  logic ctl_last_next = 1'b0;
  logic [2:0] ctl_ch_next = '0;
  logic [1:0] ctl_type_next = '0;
  logic llr_valid_next = 1'b0;
  logic [63:0] llr_data_next = '0;
  logic [7:0] llr_keep_next = '0;
  logic llr_last_next = 1'b0;
  logic [2:0] llr_ch_next = '0;
  logic [1:0] llr_type_next = '0;

  initial begin
    for (int kind = 0; kind < EVENT_KINDS + 2; kind++) directed_ev[kind] = '0;
  end

  function automatic logic [NC-1:0] random_bits(input int percent);
    logic [NC-1:0] bits;
    for (int channel = 0; channel < NC; channel++) begin
      bits[channel] = ($urandom % 100) < percent;
    end
    return bits;
  endfunction

  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    rst_n <= rst_n_next;

    psel <= apb_psel_next;
    penable <= apb_penable_next;
    pwrite <= apb_pwrite_next;
    paddr <= apb_paddr_next;
    pwdata <= apb_pwdata_next;
    pstrb <= apb_pstrb_next;
    pprot <= 3'($urandom);

    for (int kind = 0; kind < EVENT_KINDS; kind++) begin
      ev[kind] <= random_bits(event_percent) | directed_ev[kind];
      directed_ev[kind] = '0;
    end
    ev_absent <= (($urandom % 100) < event_percent) | directed_ev[KIND_ABSENT][0];
    fft_owned <= (($urandom % 100) < 50 && event_percent != 0) | directed_ev[KIND_FFT_OWNED][0];
    directed_ev[KIND_ABSENT] = '0;
    directed_ev[KIND_FFT_OWNED] = '0;

    if (($urandom % 100) < status_percent) begin
      ch_state   <= (3 * NC)'({$urandom, $urandom});
      ch_pending <= NC'($urandom);
    end
    st_valid <= ($urandom % 100) < status_percent;
    st_ch <= 3'($urandom % ((NC < 8) ? NC + 1 : 8));
    st_header <= 26'($urandom);
    st_freq <= 20'($urandom);
    st_time <= 20'($urandom);
    st_rssi <= 16'($urandom);
    st_snr <= 16'($urandom);
    st_end_valid <= ($urandom % 100) < status_percent;
    st_end_ch <= 3'($urandom % ((NC < 8) ? NC + 1 : 8));
    st_end_status <= 8'($urandom);

    m_axis_tready <= ($urandom % 100) < ready_percent;

    s_ctl_valid <= ctl_valid_next;
    s_ctl_data <= ctl_data_next;
    s_ctl_last <= ctl_last_next;
    s_ctl_ch <= ctl_ch_next;
    s_ctl_type <= ctl_type_next;
    s_llr_valid <= llr_valid_next;
    s_llr_data <= llr_data_next;
    s_llr_keep <= llr_keep_next;
    s_llr_last <= llr_last_next;
    s_llr_ch <= llr_ch_next;
    s_llr_type <= llr_type_next;
  end

  // ---------------------------------------------------------------------------
  // Register model, written from the interface document

  logic [15:0] model_tick;
  logic [31:0] model_irq_raw;
  logic [31:0] model_irq_enable;
  logic model_irq;
  logic [63:0] model_timestamp;
  logic [31:0] model_timestamp_copy;
  logic [31:0] model_load_low;
  logic [31:0] model_load_high;
  logic [31:0] model_fft_busy;
  logic [31:0] model_fft_cycles;
  logic [31:0] model_dropped_absent;
  logic [31:0] model_config[8];
  logic [31:0] model_sync_word[8];
  logic [31:0] model_threshold[8];
  logic [31:0] model_nco_freq[8];
  logic [31:0] model_gain[8];
  logic model_overflow[8];
  logic [7:0] model_end_status[8];
  logic [25:0] model_header[8];
  logic [19:0] model_freq[8];
  logic [19:0] model_time[8];
  logic [15:0] model_rssi[8];
  logic [15:0] model_snr[8];
  logic [31:0] model_count[8][COUNTERS];

  localparam logic [31:0] CONFIG_BITS = 32'h0007_37F1;
  localparam logic [31:0] SYNC_WORD_BITS = 32'h0FFF_0FFF;
  localparam logic [31:0] THRESHOLD_BITS = 32'h0FFF_0FFF;
  localparam logic [31:0] GAIN_BITS = 32'h001F_FFFF;

  // Coverage of the cases where requests meet
  int hit_counter_write_event = 0;
  int hit_counter_read_event = 0;
  int hit_counter_setup_event = 0;
  bit setup_event_seen = 1'b0;
  int hit_raw_clear_event = 0;
  int hit_overflow_clear_event = 0;
  int hit_timestamp_carry = 0;
  int hit_reset_checks = 0;

  function automatic logic [31:0] merge_bytes(
      input logic [31:0] old_word, input logic [31:0] new_word, input logic [3:0] strobe);
    logic [31:0] result;
    for (int index = 0; index < 4; index++) begin
      result[8*index+:8] = strobe[index] ? new_word[8*index+:8] : old_word[8*index+:8];
    end
    return result;
  endfunction

  function automatic logic [31:0] strobe_bits(input logic [3:0] strobe);
    return merge_bytes(32'd0, 32'hFFFF_FFFF, strobe);
  endfunction

  task automatic model_reset();
    model_tick = 16'd1200;
    model_irq_raw = '0;
    model_irq_enable = '0;
    model_irq = 1'b0;
    model_timestamp = '0;
    model_timestamp_copy = '0;
    model_load_low = '0;
    model_load_high = '0;
    model_fft_busy = '0;
    model_fft_cycles = '0;
    model_dropped_absent = '0;
    for (int channel = 0; channel < 8; channel++) begin
      model_config[channel] = 32'h0002_20C0;
      model_sync_word[channel] = 32'h0020_0010;
      model_threshold[channel] = 32'h0040_00A0;
      model_nco_freq[channel] = '0;
      model_gain[channel] = 32'h000C_0100;
      model_overflow[channel] = 1'b0;
      model_end_status[channel] = '0;
      model_header[channel] = '0;
      model_freq[channel] = '0;
      model_time[channel] = '0;
      model_rssi[channel] = '0;
      model_snr[channel] = '0;
      for (int index = 0; index < COUNTERS; index++) model_count[channel][index] = '0;
    end
  endtask

  // Address decode of the model: global registers, or channel, offset
  function automatic bit model_read(input logic [11:0] address, output logic [31:0] data);
    int word;
    int channel;
    int offset;
    word = int'(address) & 32'hFFC;
    data = '0;
    if (word < 32'h100) begin
      case (word)
        32'h000: data = ID_VALUE;
        32'h004: data = 32'(MAX_SF * 16 + NC);
        32'h008: data = {16'd0, model_tick};
        32'h010: data = model_irq_raw;
        32'h014: data = model_irq_enable;
        32'h018: data = model_irq_raw & model_irq_enable;
        32'h020: data = model_timestamp[31:0];
        32'h024: data = model_timestamp_copy;
        32'h028: data = model_load_low;
        32'h02C: data = model_load_high;
        32'h030: data = model_fft_busy;
        32'h034: data = model_fft_cycles;
        32'h040: data = model_dropped_absent;
        default: return 1'b0;
      endcase
      return 1'b1;
    end
    if (word < 32'h400 || word >= 32'h800) return 1'b0;
    channel = (word - 32'h400) >> 7;
    offset  = word & 32'h7F;
    if (channel >= NC) return 1'b0;
    if (offset >= 32'h40 && offset < 32'h40 + 4 * COUNTERS) begin
      data = model_count[channel][(offset-32'h40)>>2];
      return 1'b1;
    end
    case (offset)
      32'h00: data = model_config[channel];
      32'h04: data = model_sync_word[channel];
      32'h08: data = model_threshold[channel];
      32'h0C: data = model_nco_freq[channel];
      32'h10: data = model_gain[channel];
      32'h14:
      data = {
        16'd0,
        model_end_status[channel],
        3'd0,
        model_overflow[channel],
        ch_pending[channel],
        ch_state[3*channel+:3]
      };
      32'h18: data = {6'd0, model_header[channel]};
      32'h1C: data = {{12{model_freq[channel][19]}}, model_freq[channel]};
      32'h20: data = {{12{model_time[channel][19]}}, model_time[channel]};
      32'h24: data = {model_snr[channel], model_rssi[channel]};
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  // Register writes. Returns one when the write loads the timestamp.
  function automatic bit model_write(input logic [11:0] address, input logic [31:0] data,
                                     input logic [3:0] strobe, output logic [31:0] load_high);
    int word;
    int channel;
    int offset;
    logic [31:0] unused;
    word = int'(address) & 32'hFFC;
    load_high = '0;
    if (!model_read(address, unused)) return 1'b0;
    if (word < 32'h100) begin
      case (word)
        32'h008: model_tick = merge_bytes({16'd0, model_tick}, data, strobe) & 32'hFFFF;
        32'h010: model_irq_raw = model_irq_raw & ~(data & strobe_bits(strobe));
        32'h014: model_irq_enable = merge_bytes(model_irq_enable, data, strobe) & IRQ_MASK;
        32'h028: model_load_low = merge_bytes(model_load_low, data, strobe);
        32'h02C: begin
          model_load_high = merge_bytes(model_load_high, data, strobe);
          load_high = model_load_high;
          return 1'b1;
        end
        32'h030: model_fft_busy = merge_bytes(model_fft_busy, data, strobe);
        32'h034: model_fft_cycles = merge_bytes(model_fft_cycles, data, strobe);
        32'h040: model_dropped_absent = merge_bytes(model_dropped_absent, data, strobe);
        default: ;
      endcase
      return 1'b0;
    end
    channel = (word - 32'h400) >> 7;
    offset  = word & 32'h7F;
    if (offset >= 32'h40) begin
      model_count[channel][(offset-32'h40)>>2] =
          merge_bytes(model_count[channel][(offset-32'h40)>>2], data, strobe);
      return 1'b0;
    end
    case (offset)
      32'h00:
      model_config[channel] = merge_bytes(model_config[channel], data, strobe) & CONFIG_BITS;
      32'h04:
      model_sync_word[channel] = merge_bytes(model_sync_word[channel], data, strobe) &
          SYNC_WORD_BITS;
      32'h08:
      model_threshold[channel] = merge_bytes(model_threshold[channel], data, strobe) &
          THRESHOLD_BITS;
      32'h0C: model_nco_freq[channel] = merge_bytes(model_nco_freq[channel], data, strobe);
      32'h10: model_gain[channel] = merge_bytes(model_gain[channel], data, strobe) & GAIN_BITS;
      32'h14: if (strobe[0] && data[4]) model_overflow[channel] = 1'b0;
      default: ;
    endcase
    return 1'b0;
  endfunction

  task automatic model_check_outputs();
    if (irq !== model_irq) fail($sformatf("irq %b, model %b", irq, model_irq));
    if (timestamp !== model_timestamp) begin
      fail($sformatf("timestamp %h, model %h", timestamp, model_timestamp));
    end
    if (cfg_tick_cycles !== ((model_tick < 16) ? 16'd16 : model_tick)) begin
      fail($sformatf("cfg_tick_cycles %0d for TICK_CYCLES %0d", cfg_tick_cycles, model_tick));
    end
    for (int channel = 0; channel < NC; channel++) begin
      logic [31:0] config_word;
      config_word = model_config[channel];
      if (cfg_enable[channel] !== config_word[0] || cfg_sf[4*channel+:4] !== config_word[7:4] ||
          cfg_bw[2*channel+:2] !== config_word[9:8] || cfg_eq_capture[channel] !== config_word[10] ||
          cfg_det_log2k[2*channel+:2] !== config_word[13:12] ||
          cfg_cap_k[3*channel+:3] !== config_word[18:16]) begin
        fail($sformatf(
             "channel %0d configuration outputs differ from CH_CONFIG %h", channel, config_word));
      end
      if (cfg_s1[12*channel+:12] !== model_sync_word[channel][11:0] ||
          cfg_s2[12*channel+:12] !== model_sync_word[channel][27:16] ||
          cfg_par_thr[12*channel+:12] !== model_threshold[channel][11:0] ||
          cfg_cap_thr[12*channel+:12] !== model_threshold[channel][27:16] ||
          cfg_nco_freq[32*channel+:32] !== model_nco_freq[channel] ||
          cfg_gain[16*channel+:16] !== model_gain[channel][15:0] ||
          cfg_llr_shift[5*channel+:5] !== model_gain[channel][20:16]) begin
        fail($sformatf("channel %0d setting outputs differ from the registers", channel));
      end
    end
  endtask

  task automatic model_check_access();
    logic [31:0] expected;
    bit mapped;
    mapped = model_read(paddr, expected);
    if (pready !== 1'b1) fail("pready low in an access phase");
    if (pslverr !== !mapped) begin
      fail($sformatf("address %h: pslverr %b, mapped %b", paddr, pslverr, mapped));
    end
    if (!pwrite && prdata !== (mapped ? expected : 32'd0)) begin
      fail($sformatf("read %h: %h, model %h", paddr, prdata, mapped ? expected : 32'd0));
    end
    if (pslverr === 1'b1 && prdata !== 32'd0) fail("read data not zero with pslverr");
  endtask

  task automatic model_step();
    logic next_irq;
    logic load;
    logic [31:0] load_high;
    int channel;
    int index;
    next_irq = |(model_irq_raw & model_irq_enable);
    load = 1'b0;
    load_high = '0;

    // Access phase
    if (psel && penable && pwrite) begin
      if ((paddr & 12'hFFC) == 12'h010 && |(pwdata & strobe_bits(pstrb) & model_irq_events())) begin
        hit_raw_clear_event++;
      end
      load = model_write(paddr, pwdata, pstrb, load_high);
      if (channel_register(
              paddr, channel, index
          ) && index == 5 && pstrb[0] && pwdata[4] && ev[KIND_OVERFLOW][channel]) begin
        hit_overflow_clear_event++;
      end
    end
    if (psel && penable && !pwrite && (paddr & 12'hFFC) == 12'h020) begin
      model_timestamp_copy = model_timestamp[63:32];
    end
    if (psel && penable && channel_register(
            paddr, channel, index
        ) && index >= 16 && index < 16 + COUNTERS && ev[index-16][channel]) begin
      if (pwrite) hit_counter_write_event++;
      else hit_counter_read_event++;
    end

    // The read data is sampled in the setup phase, so an event there must show
    if (psel && !penable) begin
      setup_event_seen = !pwrite && channel_register(paddr, channel, index) && index >= 16 &&
          index < 16 + COUNTERS && ev[index-16][channel];
    end else if (psel && penable) begin
      if (setup_event_seen) hit_counter_setup_event++;
      setup_event_seen = 1'b0;
    end

    // Events
    model_irq_raw = model_irq_raw | model_irq_events();
    for (int channel = 0; channel < NC; channel++) begin
      for (int index = 0; index < COUNTERS; index++) begin
        model_count[channel][index] += 32'(ev[index][channel]);
      end
      if (ev[KIND_OVERFLOW][channel]) model_overflow[channel] = 1'b1;
    end
    model_fft_busy += 32'(fft_owned);
    model_fft_cycles += 32'd1;
    model_dropped_absent += 32'(ev_absent);
    if (st_valid && st_ch < NC) begin
      model_header[st_ch] = st_header;
      model_freq[st_ch] = st_freq;
      model_time[st_ch] = st_time;
      model_rssi[st_ch] = st_rssi;
      model_snr[st_ch] = st_snr;
    end
    if (st_end_valid && st_end_ch < NC) model_end_status[st_end_ch] = st_end_status;

    // Timestamp and interrupt
    if (load) model_timestamp = {load_high, model_load_low};
    else model_timestamp = model_timestamp + 64'd1;
    if (!load && model_timestamp[31:0] == 32'd0) hit_timestamp_carry++;
    model_irq = next_irq;
  endtask

  // Channel and word offset of a present channel's register address
  function automatic bit channel_register(input logic [11:0] address, output int channel,
                                          output int index);
    channel = int'(address[9:7]);
    index   = int'(address[6:2]);
    return address[11:10] == 2'b01 && channel < NC;
  endfunction

  function automatic logic [31:0] model_irq_events();
    logic [31:0] bits;
    bits = '0;
    for (int channel = 0; channel < NC; channel++) begin
      bits[4*channel+0] = ev[3][channel];
      bits[4*channel+1] = ev[10][channel];
      bits[4*channel+2] = ev[1][channel] | ev[2][channel];
      bits[4*channel+3] = ev[KIND_OVERFLOW][channel];
    end
    return bits;
  endfunction

  logic reset_seen_low = 1'b0;

  always @(negedge clk) begin
    if (!rst_n) begin
      // Outputs are checked once a rising edge has sampled the reset
      if (reset_seen_low) begin
        hit_reset_checks++;
        if (pready !== 1'b0 || m_axis_tvalid !== 1'b0 || irq !== 1'b0 || s_ctl_ready !== 1'b0 ||
            s_llr_ready !== 1'b0) begin
          fail($sformatf(
               "in reset: pready %b tvalid %b irq %b ready %b %b",
               pready,
               m_axis_tvalid,
               irq,
               s_ctl_ready,
               s_llr_ready
               ));
        end
      end
      reset_seen_low = 1'b1;
      model_reset();
    end else begin
      reset_seen_low = 1'b0;
      model_check_outputs();
      if (psel && penable) model_check_access();
      model_step();
    end
  end

  // ---------------------------------------------------------------------------
  // APB master. Tasks start and end at a falling edge, so transfers can run
  // back to back.

  longint access_cycle;

  task automatic apb_transfer(input bit write, input logic [11:0] address, input logic [31:0] data,
                              input logic [3:0] strobe, output logic [31:0] read_data,
                              output logic slverr, input int event_kind = -1,
                              input int event_channel = 0, input bit event_in_setup = 1'b0);
    apb_psel_next = 1'b1;
    apb_penable_next = 1'b0;
    apb_pwrite_next = write;
    apb_paddr_next = address;
    apb_pwdata_next = write ? data : 32'($urandom);
    apb_pstrb_next = write ? strobe : 4'd0;
    if (event_kind >= 0 && event_in_setup) directed_ev[event_kind][event_channel] = 1'b1;
    @(negedge clk);
    apb_penable_next = 1'b1;
    if (event_kind >= 0 && !event_in_setup) directed_ev[event_kind][event_channel] = 1'b1;
    @(negedge clk);
    access_cycle = cycle_count;
    read_data = prdata;
    slverr = pslverr;
    if (pready !== 1'b1) fail($sformatf("pready low in the access phase to %h", address));
    apb_psel_next = 1'b0;
    apb_penable_next = 1'b0;
  endtask

  task automatic apb_read(input logic [11:0] address, output logic [31:0] read_data,
                          input int event_kind = -1, input int event_channel = 0);
    logic slverr;
    apb_transfer(1'b0, address, '0, '0, read_data, slverr, event_kind, event_channel);
  endtask

  task automatic apb_write(input logic [11:0] address, input logic [31:0] data,
                           input logic [3:0] strobe = 4'hF, input int event_kind = -1,
                           input int event_channel = 0);
    logic [31:0] read_data;
    logic slverr;
    apb_transfer(1'b1, address, data, strobe, read_data, slverr, event_kind, event_channel);
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic pulse(input int kind, input int channel);
    directed_ev[kind][channel] = 1'b1;
    @(negedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Output stream sources, sink and scoreboard

  typedef struct packed {
    logic [63:0] data;
    logic [7:0]  keep;
    logic        last;
    logic [2:0]  ch;
    logic [1:0]  kind;
  } beat_t;

  beat_t ctl_expected[$];
  beat_t llr_expected[$];
  int credits = CREDITS;
  int ctl_outstanding = 0;
  int minimum_credits = CREDITS;
  bit stream_enable = 1'b0;
  int ctl_percent = 5;
  int llr_percent = 5;
  int gap_percent = 20;
  int beats_out = 0;
  int bursts_out = 0;
  int stalled_cycles = 0;
  int llr_behind_ctl = 0;
  int handshakes = 0;
  int pops = 0;
  bit burst_open = 1'b0;
  logic [2:0] burst_ch;
  logic [1:0] burst_kind;

  function automatic logic [63:0] random_word();
    return {$urandom, $urandom};
  endfunction

  function automatic logic [63:0] keep_data(input logic [63:0] data, input logic [7:0] keep);
    logic [63:0] result;
    for (int index = 0; index < 8; index++)
    result[8*index+:8] = keep[index] ? data[8*index+:8] : 8'd0;
    return result;
  endfunction

  initial begin : ctl_source
    forever begin
      int beats;
      logic [2:0] channel;
      logic [1:0] kind;
      @(negedge clk);
      if (!stream_enable || !rst_n || ($urandom % 100) >= ctl_percent) continue;
      kind = ($urandom % 2) ? BURST_META : BURST_END;
      beats = (kind == BURST_META) ? 4 : 1;
      channel = 3'($urandom % NC);
      if (credits < beats || ctl_outstanding + beats > CTL_ROOM) continue;
      credits -= beats;
      ctl_outstanding += beats;
      for (int index = 0; index < beats; index++) begin
        beat_t beat;
        beat.data = random_word();
        beat.keep = 8'hFF;
        beat.last = index == beats - 1;
        beat.ch   = channel;
        beat.kind = kind;
        while (($urandom % 100) < gap_percent && rst_n) begin
          ctl_valid_next = 1'b0;
          @(negedge clk);
        end
        ctl_valid_next = 1'b1;
        ctl_data_next = beat.data;
        ctl_last_next = beat.last;
        ctl_ch_next = beat.ch;
        ctl_type_next = beat.kind;
        @(negedge clk);
        while (rst_n && !s_ctl_ready) @(negedge clk);
        ctl_valid_next = 1'b0;
        if (!rst_n) break;
        ctl_expected.push_back(beat);
      end
    end
  end

  initial begin : llr_source
    forever begin
      int beats;
      logic [2:0] channel;
      logic [1:0] kind;
      logic [7:0] last_keep;
      @(negedge clk);
      if (!stream_enable || !rst_n || ($urandom % 100) >= llr_percent) continue;
      kind = (($urandom % 8) == 0) ? BURST_EQ : BURST_LLR;
      beats = 1 + ($urandom % 84);
      channel = 3'($urandom % NC);
      last_keep = (kind == BURST_EQ) ? 8'hFF : 8'((16'd1 << (1 + $urandom % 8)) - 16'd1);
      if (credits < beats) continue;
      credits -= beats;
      for (int index = 0; index < beats; index++) begin
        beat_t beat;
        logic [63:0] sent;
        sent = random_word();
        beat.last = index == beats - 1;
        beat.keep = beat.last ? last_keep : 8'hFF;
        beat.data = keep_data(sent, beat.keep);
        beat.ch = channel;
        beat.kind = kind;
        while (($urandom % 100) < gap_percent && rst_n) begin
          llr_valid_next = 1'b0;
          @(negedge clk);
        end
        llr_valid_next = 1'b1;
        llr_data_next = sent;
        llr_keep_next = beat.keep;
        llr_last_next = beat.last;
        llr_ch_next = beat.ch;
        llr_type_next = beat.kind;
        @(negedge clk);
        while (rst_n && !s_llr_ready) @(negedge clk);
        llr_valid_next = 1'b0;
        if (!rst_n) break;
        llr_expected.push_back(beat);
      end
    end
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      ctl_expected.delete();
      llr_expected.delete();
      credits = CREDITS;
      ctl_outstanding = 0;
      handshakes = 0;
      pops = 0;
      burst_open = 1'b0;
    end else begin
      if (fifo_pop === 1'b1) begin
        pops++;
        credits++;
      end
      if (pops > handshakes || handshakes - pops > 2) begin
        fail($sformatf("fifo_pop count %0d against %0d beats", pops, handshakes));
      end
      if (credits > CREDITS) fail("more credits returned than taken");
      if (credits < minimum_credits) minimum_credits = credits;
      if (m_axis_tvalid === 1'b1 && m_axis_tready === 1'b0) stalled_cycles++;
      if (s_llr_valid === 1'b1 && s_llr_ready === 1'b0 && dut.u_out_merge.owner_reg == 2'd1) begin
        llr_behind_ctl++;
      end
      if (m_axis_tvalid === 1'b1 && m_axis_tready === 1'b1) begin
        beat_t expected;
        bit from_ctl;
        handshakes++;
        beats_out++;
        from_ctl = m_axis_tuser == BURST_META || m_axis_tuser == BURST_END;
        if (burst_open && (m_axis_tid !== burst_ch || m_axis_tuser !== burst_kind)) begin
          fail("a burst was interleaved with another");
        end
        if (from_ctl ? ctl_expected.size() == 0 : llr_expected.size() == 0) begin
          fail($sformatf("unexpected beat of type %0d", m_axis_tuser));
        end else begin
          expected = from_ctl ? ctl_expected.pop_front() : llr_expected.pop_front();
          if (from_ctl) ctl_outstanding--;
          if (m_axis_tdata !== expected.data || m_axis_tkeep !== expected.keep ||
              m_axis_tlast !== expected.last || m_axis_tid !== expected.ch ||
              m_axis_tuser !== expected.kind) begin
            fail($sformatf(
                 "beat %h/%h/%b/%0d/%0d, expected %h/%h/%b/%0d/%0d",
                 m_axis_tdata,
                 m_axis_tkeep,
                 m_axis_tlast,
                 m_axis_tid,
                 m_axis_tuser,
                 expected.data,
                 expected.keep,
                 expected.last,
                 expected.ch,
                 expected.kind
                 ));
          end
        end
        burst_open = !m_axis_tlast;
        burst_ch   = m_axis_tid;
        burst_kind = m_axis_tuser;
        if (m_axis_tlast) bursts_out++;
      end
    end
  end

  task automatic drain_streams();
    int waited;
    stream_enable = 1'b0;
    ready_percent = 100;
    waited = 0;
    while ((ctl_expected.size() != 0 || llr_expected.size() != 0 || credits != CREDITS ||
            ctl_valid_next || llr_valid_next) && waited < 5000) begin
      @(negedge clk);
      waited++;
    end
    if (ctl_expected.size() != 0 || llr_expected.size() != 0) begin
      fail($sformatf(
           "%0d control and %0d LLR beats never left", ctl_expected.size(), llr_expected.size()));
    end
    if (credits != CREDITS) fail($sformatf("%0d credits missing after drain", CREDITS - credits));
  endtask

  // ---------------------------------------------------------------------------
  // Tests

  function automatic logic [11:0] channel_address(input int channel, input int unsigned offset);
    return 12'(HEADER_CHANNEL_BASE + HEADER_CHANNEL_STRIDE * channel + offset);
  endfunction

  // Registers of the interface document: offset, reset and defined bits
  function automatic bit document_register(input string name, output int unsigned offset,
                                           output logic [31:0] reset, output logic [31:0] bits,
                                           output bit channel);
    channel = name.substr(0, 2) == "CH_";
    reset = '0;
    bits = 32'hFFFF_FFFF;
    case (name)
      "ID": begin
        offset = 'h000;
        reset  = ID_VALUE;
      end
      "BUILD": begin
        offset = 'h004;
        reset  = 32'(MAX_SF * 16 + NC);
        bits   = 32'hFF;
      end
      "TICK_CYCLES": begin
        offset = 'h008;
        reset  = 32'd1200;
        bits   = 32'hFFFF;
      end
      "IRQ_RAW": begin
        offset = 'h010;
        bits   = IRQ_MASK;
      end
      "IRQ_ENABLE": begin
        offset = 'h014;
        bits   = IRQ_MASK;
      end
      "IRQ_STATUS": begin
        offset = 'h018;
        bits   = IRQ_MASK;
      end
      "TIMESTAMP_LO": offset = 'h020;
      "TIMESTAMP_HI": offset = 'h024;
      "TIMESTAMP_LOAD_LO": offset = 'h028;
      "TIMESTAMP_LOAD_HI": offset = 'h02C;
      "FFT_BUSY": offset = 'h030;
      "FFT_CYCLES": offset = 'h034;
      "DROPPED_ABSENT": offset = 'h040;
      "CH_CONFIG": begin
        offset = 'h00;
        reset  = 32'h0002_20C0;
        bits   = CONFIG_BITS;
      end
      "CH_SYNC_WORD": begin
        offset = 'h04;
        reset  = 32'h0020_0010;
        bits   = SYNC_WORD_BITS;
      end
      "CH_THRESHOLD": begin
        offset = 'h08;
        reset  = 32'h0040_00A0;
        bits   = THRESHOLD_BITS;
      end
      "CH_NCO_FREQ": offset = 'h0C;
      "CH_GAIN": begin
        offset = 'h10;
        reset  = 32'h000C_0100;
        bits   = GAIN_BITS;
      end
      "CH_STATUS": begin
        offset = 'h14;
        bits   = 32'hFF1F;
      end
      "CH_HEADER": begin
        offset = 'h18;
        bits   = 32'h03FF_FFFF;
      end
      "CH_FREQ": offset = 'h1C;
      "CH_TIME": offset = 'h20;
      "CH_LEVEL": offset = 'h24;
      "CH_DETECT": offset = 'h40;
      "CH_SYNC_FAIL": offset = 'h44;
      "CH_HEADER_ERROR": offset = 'h48;
      "CH_PACKET": offset = 'h4C;
      "CH_CAPTURE": offset = 'h50;
      "CH_ABORT_OVERFLOW": offset = 'h54;
      "CH_ABORT_OVERRUN": offset = 'h58;
      "CH_SEARCH_SKIP": offset = 'h5C;
      "CH_DROPPED": offset = 'h60;
      "CH_SATURATED": offset = 'h64;
      "CH_PACKET_END": offset = 'h68;
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  localparam int DOCUMENT_REGISTERS = 34;

  task automatic test_header_agrees();
    int unsigned offset;
    logic [31:0] reset;
    logic [31:0] bits;
    bit channel;
    int found;
    found = 0;
    if (HEADER_CHANNEL_BASE != 'h400 || HEADER_CHANNEL_STRIDE != 'h80) begin
      fail("header channel base or stride");
    end
    for (int index = 0; index < HEADER_GLOBAL_COUNT; index++) begin
      if (!document_register(
              header_global_name[index], offset, reset, bits, channel
          ) || channel || offset != header_global_offset[index]) begin
        fail($sformatf(
             "header register %s at %h", header_global_name[index], header_global_offset[index]));
      end else begin
        found++;
      end
      if (header_global_has_reset[index] && header_global_reset[index] != reset) begin
        fail($sformatf("header reset of %s", header_global_name[index]));
      end
    end
    for (int index = 0; index < HEADER_CHANNEL_COUNT; index++) begin
      if (!document_register(
              header_channel_name[index], offset, reset, bits, channel
          ) || !channel || offset != header_channel_offset[index]) begin
        fail($sformatf(
             "header register %s at %h", header_channel_name[index], header_channel_offset[index]));
      end else begin
        found++;
      end
      if (header_channel_has_reset[index] && header_channel_reset[index] != reset) begin
        fail($sformatf("header reset of %s", header_channel_name[index]));
      end
    end
    if (found != DOCUMENT_REGISTERS) begin
      fail($sformatf("header lists %0d of %0d registers", found, DOCUMENT_REGISTERS));
    end

    // Fields lie inside the defined bits and cover them
    for (int index = 0; index < HEADER_FIELD_COUNT; index++) begin
      logic [31:0] covered;
      covered = '0;
      void'(document_register(header_field_register[index], offset, reset, bits, channel));
      if ((header_field_mask[index] & ~bits) != 0 ||
          header_field_mask[index][header_field_shift[index]] !== 1'b1 ||
          (header_field_shift[index] > 0 &&
           (header_field_mask[index] & ((32'd1 << header_field_shift[index]) - 1)) != 0)) begin
        fail($sformatf("header field %s_%s", header_field_register[index], header_field_name[index]
             ));
      end
      for (int other = 0; other < HEADER_FIELD_COUNT; other++) begin
        if (header_field_register[other] == header_field_register[index]) begin
          covered |= header_field_mask[other];
        end
      end
      if (covered != bits && header_field_register[index] != "BUILD") begin
        fail($sformatf(
             "fields of %s cover %h, defined %h", header_field_register[index], covered, bits));
      end
    end
    $display("header check: %0d registers, %0d fields", found, HEADER_FIELD_COUNT);
  endtask

  task automatic test_reset_values();
    logic [31:0] data;
    int checked;
    checked = 0;
    for (int index = 0; index < HEADER_GLOBAL_COUNT; index++) begin
      apb_read(12'(header_global_offset[index]), data);
      // The free-running counters move on after reset
      if (header_global_has_reset[index] && header_global_name[index] != "TIMESTAMP_LO" &&
          header_global_name[index] != "FFT_CYCLES") begin
        checked++;
        if (data !== header_global_reset[index]) begin
          fail($sformatf(
               "%s reads %h after reset, header %h",
               header_global_name[index],
               data,
               header_global_reset[index]
               ));
        end
      end
    end
    for (int channel = 0; channel < NC; channel++) begin
      for (int index = 0; index < HEADER_CHANNEL_COUNT; index++) begin
        apb_read(channel_address(channel, header_channel_offset[index]), data);
        checked++;
        if (data !== header_channel_reset[index]) begin
          fail($sformatf(
               "%s of channel %0d reads %h after reset", header_channel_name[index], channel, data
               ));
        end
      end
    end
    $display("reset values: %0d registers compared with the header", checked);
  endtask

  task automatic test_unmapped();
    logic [31:0] data;
    logic slverr;
    int errors_seen;
    int expected_unmapped;
    errors_seen = 0;
    expected_unmapped = 1024 - HEADER_GLOBAL_COUNT - HEADER_CHANNEL_COUNT * NC;
    for (int word = 0; word < 1024; word++) begin
      apb_transfer(1'b0, 12'(word * 4 + ($urandom % 4)), '0, '0, data, slverr);
      errors_seen += int'(slverr);
    end
    if (errors_seen != expected_unmapped) begin
      fail($sformatf("%0d error responses, %0d unmapped words", errors_seen, expected_unmapped));
    end

    // Writes to unmapped addresses must change nothing
    for (int word = 0; word < 1024; word++) begin
      logic [31:0] unused;
      if (!model_read(12'(word * 4), unused)) begin
        apb_write(12'(word * 4), 32'hFFFF_FFFF, 4'hF);
      end
    end
    for (int word = 0; word < 1024; word++) begin
      logic [31:0] unused;
      if (model_read(12'(word * 4), unused)) apb_read(12'(word * 4), data);
    end
    $display("unmapped: %0d error responses", errors_seen);
  endtask

  task automatic test_access_types();
    logic [31:0] data;
    logic [31:0] patterns[3];
    patterns[0] = 32'hFFFF_FFFF;
    patterns[1] = 32'h0000_0000;
    patterns[2] = 32'hA5C3_5A3C;
    for (int round = 0; round < 4; round++) begin
      for (int word = 0; word < 1024; word++) begin
        logic [31:0] unused;
        if (!model_read(12'(word * 4), unused)) continue;
        apb_write(12'(word * 4), (round < 3) ? patterns[round] : $urandom,
                  (round < 3) ? 4'hF : 4'($urandom));
        apb_read(12'(word * 4), data);
      end
    end
  endtask

  task automatic test_counters();
    logic [31:0] data;
    for (int channel = 0; channel < NC; channel++) begin
      for (int index = 0; index < COUNTERS; index++) begin
        apb_write(channel_address(channel, 'h40 + 4 * index), 32'hFFFF_FFFF);
        pulse(index, channel);
        idle(1);
        apb_read(channel_address(channel, 'h40 + 4 * index), data);
        if (data !== 32'd0)
          fail($sformatf("counter %0d of channel %0d did not wrap", index, channel));
      end
    end
    apb_write(12'h040, 32'hFFFF_FFFF);
    pulse(KIND_ABSENT, 0);
    apb_read(12'h040, data);
    if (data !== 32'd0) fail("DROPPED_ABSENT did not wrap");
    apb_write(12'h030, 32'h0000_0010);
    pulse(KIND_FFT_OWNED, 0);
    pulse(KIND_FFT_OWNED, 0);
    apb_read(12'h030, data);
    if (data !== 32'h12) fail($sformatf("FFT_BUSY %h after two busy cycles from 0x10", data));
  endtask

  task automatic test_meetings();
    logic [31:0] data;
    logic [31:0] previous;
    logic slverr;
    int channel;
    channel = NC - 1;

    // Counter written as it counts
    apb_write(channel_address(channel, 'h4C), 32'h0000_1000, 4'hF, 3, channel);
    apb_read(channel_address(channel, 'h4C), data);
    if (data !== 32'h0000_1001) fail($sformatf("written counter meeting an event reads %h", data));
    apb_write(12'h040, 32'h0000_0200, 4'hF, KIND_ABSENT, 0);
    apb_read(12'h040, data);
    if (data !== 32'h0000_0201) fail($sformatf("DROPPED_ABSENT meeting an event reads %h", data));
    apb_write(channel_address(channel, 'h60), 32'h1234_5678, 4'b0010, 8, channel);
    apb_read(channel_address(channel, 'h60), data);
    if (data !== 32'h0000_5601) fail($sformatf("byte write meeting an event reads %h", data));

    // Counter read as it counts
    apb_read(channel_address(channel, 'h40), previous);
    apb_read(channel_address(channel, 'h40), data, 0, channel);
    if (data !== previous) fail("a read meeting an event did not return the old value");
    apb_read(channel_address(channel, 'h40), data);
    if (data !== previous + 1) fail("the event met by a read was lost");

    // Counter and IRQ_RAW read with an event in the setup phase
    apb_read(channel_address(channel, 'h44), previous);
    apb_transfer(1'b0, channel_address(channel, 'h44), '0, '0, data, slverr, 1, channel, 1'b1);
    if (data !== previous + 1) fail($sformatf("setup-phase event missing from the read, %h", data));
    apb_write(12'h010, 32'hFFFF_FFFF);
    apb_transfer(1'b0, 12'h010, '0, '0, data, slverr, 3, channel, 1'b1);
    if (data !== (32'd1 << (4 * channel))) begin
      fail($sformatf("IRQ_RAW %h after a setup-phase event", data));
    end
    apb_write(12'h010, 32'hFFFF_FFFF);

    // Counter written with an event, then read back at once and one cycle later
    apb_write(channel_address(channel, 'h48), 32'h0000_00FF, 4'h1, 2, channel);
    apb_read(channel_address(channel, 'h48), data);
    if (data !== 32'h0000_0100) fail($sformatf("carry after a written event reads %h", data));
    apb_write(channel_address(channel, 'h48), 32'h0000_0300, 4'h2, 2, channel);
    apb_transfer(1'b0, channel_address(channel, 'h48), '0, '0, data, slverr, 2, channel, 1'b1);
    if (data !== 32'h0000_0302) fail($sformatf("written event and setup event read %h", data));

    // IRQ_RAW cleared as a new event of the same bit arrives
    pulse(1, channel);
    idle(1);
    apb_write(12'h010, 32'd1 << (4 * channel + 2), 4'hF, 2, channel);
    apb_read(12'h010, data);
    if (!data[4*channel+2]) fail("IRQ_RAW bit lost when its clear met a new event");
    apb_write(12'h010, 32'hFFFF_FFFF);
    apb_read(12'h010, data);
    if (data !== 32'd0) fail("IRQ_RAW not cleared");

    // OVERFLOW cleared as a new overflow arrives
    pulse(KIND_OVERFLOW, channel);
    idle(1);
    apb_write(channel_address(channel, 'h14), 32'h10, 4'h1, KIND_OVERFLOW, channel);
    apb_read(channel_address(channel, 'h14), data);
    if (!data[4]) fail("CH_STATUS.OVERFLOW lost when its clear met a new overflow");
    apb_write(channel_address(channel, 'h14), 32'h10, 4'h2);
    apb_read(channel_address(channel, 'h14), data);
    if (!data[4]) fail("CH_STATUS.OVERFLOW cleared without its byte strobe");
    apb_write(channel_address(channel, 'h14), 32'h10, 4'h1);
    apb_read(channel_address(channel, 'h14), data);
    if (data[4]) fail("CH_STATUS.OVERFLOW not cleared");
    apb_transfer(1'b0, channel_address(channel, 'h14), '0, '0, data, slverr, KIND_OVERFLOW, channel,
                 1'b1);
    if (!data[4]) fail("CH_STATUS.OVERFLOW set in the setup phase missing from the read");
    apb_write(channel_address(channel, 'h14), 32'h10, 4'h1);
    apb_write(12'h010, 32'hFFFF_FFFF);
  endtask

  task automatic test_timestamp();
    logic [31:0] low;
    logic [31:0] high;
    logic [31:0] first;
    longint first_cycle;
    longint load_cycle;
    logic [63:0] loaded;
    logic [63:0] expected;

    // Counts every cycle
    apb_read(12'h020, first);
    first_cycle = access_cycle;
    idle(37);
    apb_read(12'h020, low);
    if (low - first !== 32'(access_cycle - first_cycle)) begin
      fail($sformatf("timestamp moved %0d in %0d cycles", low - first, access_cycle - first_cycle));
    end

    // Load just below the carry of the low word and read across it
    loaded = 64'h0000_7FFF_FFFF_FFE8;
    apb_write(12'h028, loaded[31:0]);
    apb_write(12'h02C, 32'hDEAD_0000, 4'b1100);
    apb_write(12'h02C, loaded[63:32], 4'b0011);
    load_cycle = access_cycle;
    loaded[63:48] = 16'hDEAD;
    for (int round = 0; round < 20; round++) begin
      apb_read(12'h020, low);
      expected = loaded + 64'(access_cycle - load_cycle - 1);
      apb_read(12'h024, high);
      if ({high, low} !== expected) begin
        fail($sformatf("timestamp %h_%h, expected %h", high, low, expected));
      end
    end
    if (low > 32'h100) fail("timestamp reads did not cross the carry");

    // The high copy only moves on a TIMESTAMP_LO read
    idle(5);
    apb_read(12'h024, high);
    if (high !== expected[63:32]) fail("TIMESTAMP_HI changed without a TIMESTAMP_LO read");

    // TIMESTAMP_LO read in the cycles around the carry. A read started at a
    // falling edge has its access phase two cycles later.
    for (int delta = -2; delta <= 2; delta++) begin
      longint target;
      loaded = 64'h0000_4321_FFFF_FFF0;
      apb_write(12'h028, loaded[31:0]);
      apb_write(12'h02C, loaded[63:32]);
      load_cycle = access_cycle;
      target = load_cycle + 1 + 15 + delta;
      while (cycle_count + 2 < target) idle(1);
      apb_read(12'h020, low);
      apb_read(12'h024, high);
      expected = loaded + 64'(target - load_cycle - 1);
      if (access_cycle - 2 != target) fail("carry read not aligned");
      if ({high, low} !== expected) begin
        fail($sformatf("timestamp %h_%h at the carry, expected %h", high, low, expected));
      end
    end
  endtask

  task automatic test_irq();
    logic [31:0] data;
    int channel;
    channel = 0;
    apb_write(12'h014, 32'd0);
    pulse(3, channel);
    idle(3);
    if (irq !== 1'b0) fail("irq without an enabled bit");
    apb_read(12'h018, data);
    if (data !== 32'd0) fail("IRQ_STATUS set without an enable");
    apb_write(12'h014, 32'd1 << (4 * channel));
    idle(2);
    if (irq !== 1'b1) fail("irq not raised by an enabled pending bit");
    apb_read(12'h018, data);
    if (data !== (32'd1 << (4 * channel))) fail("IRQ_STATUS");
    apb_write(12'h010, 32'd1 << (4 * channel));
    idle(2);
    if (irq !== 1'b0) fail("irq still high after the clear");

    // Every event source of every channel
    apb_write(12'h014, 32'hFFFF_FFFF);
    for (int index = 0; index < NC; index++) begin
      int kinds[5] = '{3, 10, 1, 2, KIND_OVERFLOW};
      int bit_of_kind[5] = '{0, 1, 2, 2, 3};
      for (int event_index = 0; event_index < 5; event_index++) begin
        pulse(kinds[event_index], index);
        idle(1);
        apb_read(12'h010, data);
        if (data !== (32'd1 << (4 * index + bit_of_kind[event_index]))) begin
          fail($sformatf(
               "IRQ_RAW %h after event %0d of channel %0d", data, kinds[event_index], index));
        end
        if (irq !== 1'b1) fail("irq low with an enabled pending bit");
        apb_write(12'h010, data);
      end
    end
    apb_write(12'h014, 32'd0);
  endtask

  task automatic random_accesses(input int cycles);
    logic [31:0] data;
    longint stop;
    stop = cycle_count + cycles;
    while (cycle_count < stop) begin
      int choice;
      logic [11:0] address;
      choice = $urandom % 100;
      if (choice < 70) begin
        // Mostly mapped registers of present channels
        int channel;
        channel = $urandom % NC;
        if ($urandom % 3 == 0) begin
          address = 12'(header_global_offset[$urandom%HEADER_GLOBAL_COUNT]);
        end else begin
          address = channel_address(channel, header_channel_offset[$urandom%HEADER_CHANNEL_COUNT]);
        end
      end else begin
        address = 12'($urandom);
      end
      if ($urandom % 2) apb_read(address, data);
      else apb_write(address, $urandom, 4'($urandom));
      if ($urandom % 4 == 0) idle($urandom % 4);
    end
  endtask

  task automatic test_random(input int cycles);
    apb_write(12'h014, 32'hFFFF_FFFF);
    event_percent  = 5;
    status_percent = 5;
    ready_percent  = 70;
    stream_enable  = 1'b1;
    random_accesses(cycles / 2);

    // Sink stalled until the credits run out
    ready_percent = 0;
    ctl_percent   = 20;
    llr_percent   = 20;
    random_accesses(6000);
    if (minimum_credits > 8) fail($sformatf("sink stall left %0d credits", minimum_credits));
    ready_percent = 30;
    ctl_percent   = 5;
    llr_percent   = 5;
    random_accesses(cycles / 2);
    drain_streams();
    event_percent  = 0;
    status_percent = 0;
  endtask

  // Control FIFO filled to its depth behind an LLR burst held open. vrx_sync
  // never has more beats unsent than the FIFO holds, so none may be refused.
  task automatic test_control_full();
    beat_t beat;
    ready_percent = 100;

    // First beat of a two-beat LLR burst takes the merge
    credits -= 2;
    beat.data = random_word();
    beat.keep = 8'hFF;
    beat.last = 1'b0;
    beat.ch = 3'd0;
    beat.kind = BURST_LLR;
    llr_valid_next = 1'b1;
    llr_data_next = beat.data;
    llr_keep_next = beat.keep;
    llr_last_next = beat.last;
    llr_ch_next = beat.ch;
    llr_type_next = beat.kind;
    @(negedge clk);
    while (!s_llr_ready) @(negedge clk);
    llr_valid_next = 1'b0;
    llr_expected.push_back(beat);

    // End-status beats back to back, each taken at once
    for (int index = 0; index < CTL_ROOM; index++) begin
      credits -= 1;
      ctl_outstanding += 1;
      beat.data = random_word();
      beat.last = 1'b1;
      beat.ch = 3'(index % NC);
      beat.kind = BURST_END;
      ctl_valid_next = 1'b1;
      ctl_data_next = beat.data;
      ctl_last_next = beat.last;
      ctl_ch_next = beat.ch;
      ctl_type_next = beat.kind;
      @(negedge clk);
      if (!s_ctl_ready) fail($sformatf("control FIFO refused beat %0d of %0d", index, CTL_ROOM));
      while (!s_ctl_ready) @(negedge clk);
      ctl_expected.push_back(beat);
    end
    ctl_valid_next = 1'b0;

    // The last LLR beat frees the merge
    beat.data = random_word();
    beat.keep = 8'h0F;
    beat.data[63:32] = '0;
    beat.last = 1'b1;
    beat.ch = 3'd0;
    beat.kind = BURST_LLR;
    llr_valid_next = 1'b1;
    llr_data_next = beat.data;
    llr_keep_next = beat.keep;
    llr_last_next = beat.last;
    llr_ch_next = beat.ch;
    llr_type_next = beat.kind;
    @(negedge clk);
    while (!s_llr_ready) @(negedge clk);
    llr_valid_next = 1'b0;
    llr_expected.push_back(beat);
    drain_streams();
  endtask

  task automatic test_reset_in_traffic();
    logic [31:0] data;
    logic slverr;
    event_percent  = 5;
    status_percent = 5;
    ready_percent  = 50;
    stream_enable  = 1'b1;
    apb_write(12'h014, 32'hFFFF_FFFF);
    random_accesses(3000);

    // Reset with beats in flight, then an access in the first cycle after it
    ready_percent = 10;
    random_accesses(500);
    rst_n_next = 1'b0;
    idle(6);
    stream_enable  = 1'b0;
    event_percent  = 0;
    status_percent = 0;
    idle(2);
    rst_n_next = 1'b1;
    apb_transfer(1'b0, 12'h020, '0, '0, data, slverr);
    if (data !== 32'd1 || slverr !== 1'b0) begin
      fail($sformatf("first access after reset read TIMESTAMP_LO %h, error %b", data, slverr));
    end
    if (m_axis_tvalid !== 1'b0) fail("output beat left over after reset");
    stream_enable = 1'b1;
    ready_percent = 60;
    random_accesses(3000);
    drain_streams();
  endtask

  // Watchdog
  always @(negedge clk) begin
    if (cycle_count > WATCHDOG_CYCLES) begin
      $display("ERROR: watchdog expired at cycle %0d", cycle_count);
      $fatal(1, "watchdog");
    end
  end

  initial begin : main
    logic [31:0] data;
    logic slverr;
    void'($urandom(SEED));
    $display("tb_vrx_regs NUM_CHANNELS %0d MAX_SF %0d seed %0d", NC, MAX_SF, SEED);
    test_header_agrees();

    // Reset, then an access in the first cycle after it
    idle(6);
    rst_n_next = 1'b1;
    apb_transfer(1'b0, 12'h020, '0, '0, data, slverr);
    if (data !== 32'd1 || slverr !== 1'b0) begin
      fail($sformatf("first access after reset read TIMESTAMP_LO %h, error %b", data, slverr));
    end

    test_reset_values();
    test_unmapped();
    test_access_types();
    test_counters();
    test_meetings();
    test_timestamp();
    test_irq();
    test_random(RANDOM_CYCLES);
    test_control_full();
    test_reset_in_traffic();
    idle(4);

    $display("coverage: counter write/event %0d, counter read/event %0d, IRQ clear/event %0d",
             hit_counter_write_event, hit_counter_read_event, hit_raw_clear_event);
    $display("coverage: overflow clear/event %0d, timestamp carries %0d, reset checks %0d",
             hit_overflow_clear_event, hit_timestamp_carry, hit_reset_checks);
    $display("coverage: counter read/setup event %0d", hit_counter_setup_event);
    $display("stream: %0d beats in %0d bursts, %0d stalled cycles, minimum credits %0d", beats_out,
             bursts_out, stalled_cycles, minimum_credits);
    $display("stream: LLR source held behind a control burst in %0d cycles", llr_behind_ctl);
    if (hit_counter_write_event == 0 || hit_counter_read_event == 0 || hit_raw_clear_event == 0 ||
        hit_overflow_clear_event == 0 || hit_timestamp_carry == 0 || hit_reset_checks == 0 ||
        hit_counter_setup_event == 0) begin
      fail("a meeting case was never reached");
    end
    if (bursts_out < 100 || stalled_cycles == 0 || llr_behind_ctl == 0) begin
      fail("too little output traffic");
    end
    if (errors != 0) begin
      $display("FAILED: %0d errors", errors);
      $fatal(1, "tb_vrx_regs failed");
    end
    $display("PASSED");
    $finish;
  end

endmodule
