// Counts from the ports for checking the covergroup bins of one run

class otoe_tally;
  virtual otoe_tb_if vif;
  int refusal[int];  // by reason
  int outcome[int][int];  // by status, then session
  int before_host[int];  // age of the last accept at a host frame's end
  int after_host[int];  // age of the last host frame end at an accept
  int before_ack[int];
  int after_ack[int];
  longint last_accept = -100;
  longint last_host_end = -100;
  longint last_ack_end = -100;

  function new(virtual otoe_tb_if vif);
    this.vif = vif;
  endfunction

  static function void bump(ref int counts[int], input int key);
    if (!counts.exists(key)) counts[key] = 0;
    counts[key]++;
  endfunction

  // Ports of the cycle that just ended, and the frame whose last beat
  // transferred in it, classified by the environment
  function void step(longint cycle, bit host_end, bit ack_end);
    if (vif.rst) begin
      last_accept   = -100;
      last_host_end = -100;
      last_ack_end  = -100;
      return;
    end

    // triggers and outcomes
    if (vif.s_trig_valid && !vif.s_trig_accept) bump(refusal, int'(vif.s_trig_reason));
    if (vif.m_outcome_valid && vif.m_outcome_status >= 1 && vif.m_outcome_status <= 3) begin
      int status = int'(vif.m_outcome_status);
      if (!outcome.exists(status) || !outcome[status].exists(int'(vif.m_outcome_session)))
        outcome[status][int'(vif.m_outcome_session)] = 0;
      outcome[status][int'(vif.m_outcome_session)]++;
    end

    // An accept meets the frame ends before this cycle, a frame end the
    // accepts up to this cycle
    if (vif.s_trig_valid && vif.s_trig_accept) begin
      if (cycle - last_host_end <= 15) bump(after_host, int'(cycle - last_host_end));
      if (cycle - last_ack_end <= 15) bump(after_ack, int'(cycle - last_ack_end));
      last_accept = cycle;
    end
    if (host_end) begin
      if (cycle - last_accept <= 15) bump(before_host, int'(cycle - last_accept));
      last_host_end = cycle;
    end
    if (ack_end) begin
      if (cycle - last_accept <= 15) bump(before_ack, int'(cycle - last_accept));
      last_ack_end = cycle;
    end
  endfunction

  static function string list(int counts[int]);
    string text = "";
    foreach (counts[key]) text = {text, $sformatf(" %0d:%0d", key, counts[key])};
    return text == "" ? " none" : text;
  endfunction

  function void print(int completions[int]);
    $display("tally refusal reason:count%s", list(refusal));
    foreach (outcome[status]) $display("tally outcome %0d session:count%s", status, list(outcome[status]));
    $display("tally completion status:count%s", list(completions));
    $display("tally before_host age:count%s", list(before_host));
    $display("tally after_host age:count%s", list(after_host));
    $display("tally before_ack age:count%s", list(before_ack));
    $display("tally after_ack age:count%s", list(after_ack));
  endfunction
endclass
