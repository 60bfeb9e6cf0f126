// Port and bank monitors

module thy_hist_tb_monitor
  import thy_hist_pkg::*;
(
    input logic                                             clk,
    input logic                                             rst_n,
    input longint                                           cycle,
    input logic                                             frame,
    input logic                                             irq,
    input logic                                             s_axis_tvalid,
    input logic                                             s_axis_tready,
    input logic   [    AXIS_W-1:0]                          s_axis_tdata,
    input logic                                             psel,
    input logic                                             penable,
    input logic                                             pwrite,
    input logic   [APB_ADDR_W-1:0]                          paddr,
    input logic   [          31:0]                          pwdata,
    input logic   [          31:0]                          prdata,
    input logic                                             pready,
    input logic                                             pslverr,
    input logic                                             m_axi_awvalid,
    input logic                                             m_axi_awready,
    input logic                                             m_axi_wvalid,
    input logic                                             m_axi_wready,
    input logic                                             m_axi_bvalid,
    input logic                                             m_axi_bready,
    input logic   [      ID_W-1:0]                          m_axi_bid,
    input logic                                             m_axi_arvalid,
    input logic                                             m_axi_arready,
    input logic                                             m_axi_rvalid,
    input logic                                             m_axi_rready,
    input logic   [      ID_W-1:0]                          m_axi_rid,
    input bit                                               r_stray,
    input bit                                               b_stray,
    input logic   [     BANKS-1:0][$bits(bank_state_e)-1:0] bank_state
);

  int reset_fd;
  int take_fd;
  int frame_fd;
  int apb_fd;
  int bank_fd;
  int image_fd;
  int stray_fd;
  int irq_fd;
  bit opened;

  longint reset_start;
  logic rst_n_past;
  bit first_edge;
  logic irq_seen;
  logic [BANKS-1:0][$bits(bank_state_e)-1:0] state_seen;
  logic [ADDR_W-1:0] bank_base[BANKS];
  logic [ADDR_W-1:0] bank_size;
  longint last_handshake;
  longint takes;
  longint accesses;
  longint closes;

  // Open the monitor files in the test folder
  function automatic string open(input string dir);
    string names[8];
    int fds[8];

    names = '{
        "mon_reset.txt",
        "mon_take.txt",
        "mon_frame.txt",
        "mon_apb.txt",
        "mon_bank.txt",
        "mon_image.txt",
        "mon_stray.txt",
        "mon_irq.txt"
    };
    foreach (names[i]) begin
      fds[i] = $fopen({dir, "/", names[i]}, "w");
      if (fds[i] == 0) return {"cannot write ", dir, "/", names[i]};
    end
    reset_fd = fds[0];
    take_fd = fds[1];
    frame_fd = fds[2];
    apb_fd = fds[3];
    bank_fd = fds[4];
    image_fd = fds[5];
    stray_fd = fds[6];
    irq_fd = fds[7];
    opened = 1'b1;

    reset_start = -1;
    rst_n_past = 1'b0;
    first_edge = 1'b1;
    irq_seen = 1'b0;
    state_seen = '0;
    bank_base[0] = '0;
    bank_base[1] = '0;
    bank_size = '0;
    last_handshake = -1;
    takes = 0;
    accesses = 0;
    closes = 0;
    return "";
  endfunction

  // Close the open reset span and every file
  function automatic void close(input longint last);
    if (!opened) return;
    opened = 1'b0;
    if (reset_start >= 0) $fdisplay(reset_fd, "%0d %0d", reset_start, last);
    $fclose(reset_fd);
    $fclose(take_fd);
    $fclose(frame_fd);
    $fclose(apb_fd);
    $fclose(bank_fd);
    $fclose(image_fd);
    $fclose(stray_fd);
    $fclose(irq_fd);
  endfunction

  // Note the bank registers of every write taken
  function automatic void track_bank_registers();
    case (paddr)
      REG_BANK0_BASE_LO: bank_base[0][31:0] = pwdata;
      REG_BANK0_BASE_HI: bank_base[0][ADDR_W-1:32] = pwdata[ADDR_W-33:0];
      REG_BANK1_BASE_LO: bank_base[1][31:0] = pwdata;
      REG_BANK1_BASE_HI: bank_base[1][ADDR_W-1:32] = pwdata[ADDR_W-33:0];
      REG_BANK_SIZE_LO: bank_size[31:0] = pwdata;
      REG_BANK_SIZE_HI: bank_size[ADDR_W-1:32] = pwdata[ADDR_W-33:0];
      default: ;
    endcase
  endfunction

  // Write the image of a bank that closed
  function automatic void dump_bank(input int bank);
    logic [ADDR_W:0] end_byte;
    longint words[$];

    end_byte = {1'b0, bank_base[bank]} + {1'b0, bank_size};
    thy_hist_tb.u_memory.collect(longint'(64'(bank_base[bank]) >> WORD_SHIFT),
                                 longint'(64'(end_byte) >> WORD_SHIFT));
    words = thy_hist_tb.u_memory.image_words;

    $fdisplay(image_fd, "close %0d %0d %0d", cycle, bank, words.size());
    foreach (words[i])
    $fdisplay(image_fd, "%010h %032h", words[i] << WORD_SHIFT, thy_hist_tb.u_memory.peek(words[i]));
    closes++;
  endfunction

  // Log every edge
  always @(posedge clk) begin
    if (opened) begin
      if (!rst_n && reset_start < 0) reset_start = cycle;
      if (rst_n && reset_start >= 0) begin
        $fdisplay(reset_fd, "%0d %0d", reset_start, cycle - 1);
        reset_start = -1;
      end

      if (frame) $fdisplay(frame_fd, "%0d", cycle);

      if (first_edge || irq !== irq_seen) begin
        $fdisplay(irq_fd, "%0d %0d", cycle, irq);
        irq_seen = irq;
      end

      // Records taken
      if (s_axis_tvalid && s_axis_tready) begin
        $fdisplay(take_fd, "%0d %064h", cycle, s_axis_tdata);
        takes++;
        last_handshake = cycle;
      end

      // APB accesses
      if (psel && penable && pready) begin
        if (pwrite) begin
          $fdisplay(apb_fd, "%0d W %03h %08h %0d", cycle, paddr, pwdata, pslverr);
          if (!pslverr) track_bank_registers();
        end else begin
          $fdisplay(apb_fd, "%0d R %03h %08h %0d", cycle, paddr, prdata, pslverr);
        end
        accesses++;
        last_handshake = cycle;
      end

      // Memory transfers, strays named
      if (m_axi_bvalid && m_axi_bready && b_stray)
        $fdisplay(stray_fd, "%0d B %0d", cycle, m_axi_bid);
      if (m_axi_rvalid && m_axi_rready && r_stray)
        $fdisplay(stray_fd, "%0d R %0d", cycle, m_axi_rid);
      if ((m_axi_awvalid && m_axi_awready) || (m_axi_wvalid && m_axi_wready) ||
          (m_axi_bvalid && m_axi_bready) || (m_axi_arvalid && m_axi_arready) ||
          (m_axi_rvalid && m_axi_rready))
        last_handshake = cycle;

      // Bank states, and the image at each close
      // A state seen just after a reset edge is the reset value or, at edge 0,
      // random initial state, so it never counts as a close.
      for (int bank = 0; bank < BANKS; bank++) begin
        if (first_edge || bank_state[bank] !== state_seen[bank]) begin
          $fdisplay(bank_fd, "%0d %0d %0d", cycle, bank, bank_state[bank]);
          if (bank_state[bank] === BANK_CLOSED && rst_n_past) dump_bank(bank);
        end
      end
      state_seen = bank_state;
      rst_n_past = rst_n;
      first_edge = 1'b0;
    end
  end

endmodule
