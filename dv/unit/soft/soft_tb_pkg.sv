// Reference model of the input framing rules, and testbench types
package soft_tb_pkg;
  import acf_pkg::*;

  typedef struct {
    int     tag;
    int     passes;
    op_e    op;
    route_e route;
    code_e  code;
    int     shortening;
    int     job;
  } tb_job_t;

  typedef struct {
    logic [31:0] data;
    logic        last;
    logic        first;
    int          pass;
    int          tag;
  } tb_beat_t;

  typedef enum int {
    EVENT_CLOSE,
    EVENT_DROP
  } event_kind_e;

  typedef struct {
    event_kind_e kind;
    int          job;
    int          pass;
    logic        last;
    logic        framing;
  } tb_event_t;

  typedef struct {
    logic [31:0] data;
    logic [31:0] raw;
    logic        first;
    logic        last;
    int          job;
    code_e       code;
    int          shortening;
  } tb_word_t;

  typedef struct {
    int          addr;
    logic [31:0] data;
  } tb_write_t;

  // Code table of the interface specification
  function automatic int spec_n(code_e code);
    case (code)
      CODE_63_45:   return 63;
      CODE_255_191: return 255;
      default:      return 1023;
    endcase
  endfunction

  function automatic int spec_k(code_e code);
    case (code)
      CODE_63_45:   return 45;
      CODE_255_191: return 191;
      default:      return 813;
    endcase
  endfunction

  function automatic int job_bits(tb_job_t job);
    return (job.op == OP_ENCODE ? spec_k(job.code) : spec_n(job.code)) - job.shortening;
  endfunction

  function automatic int job_beats(tb_job_t job);
    return (job_bits(job) + 31) / 32;
  endfunction

  function automatic logic [10:0] beat_user(tb_beat_t beat);
    logic [10:0] user;
    user = {beat.first, 2'(beat.pass), 8'(beat.tag)};
    return user;
  endfunction

  function automatic bit same_event(tb_event_t a, tb_event_t b);
    if (a.kind != b.kind) return 1'b0;
    if (a.kind == EVENT_DROP) return 1'b1;
    return a.job == b.job && a.pass == b.pass && a.last == b.last && a.framing == b.framing;
  endfunction

  function automatic bit same_word(tb_word_t a, tb_word_t b);
    return a.data == b.data && a.raw == b.raw && a.first == b.first && a.last == b.last
        && a.job == b.job && a.code == b.code && a.shortening == b.shortening;
  endfunction

  localparam int NAMES_NONE = -1;
  localparam int NAMES_BEYOND = -2;

  // The framing table applied to beats in acceptance order. The testbench lists the jobs not yet
  // dispatched as waiting, up to a full pending queue, so a job less than PENDING_DEPTH places
  // behind the head is always among the jobs that still expect passes.
  class soft_model;
    tb_job_t          jobs           [$];
    tb_event_t        events         [$];
    tb_word_t         hard_words     [$];
    tb_word_t         enc_words      [$];
    tb_write_t        writes         [$];
    int               reachable;
    int               framing_closes;
    int               fill_words;

    int               head;
    int               pass_index;
    bit               open;
    logic      [31:0] received       [$];

    function new();
      reachable = 0;
    endfunction

    // Bit t of the pass as received, zero past the beats that arrived
    function automatic bit pass_bit(int t);
      if (t / 32 >= received.size()) return 1'b0;
      return received[t/32][t%32];
    endfunction

    function automatic void emit_words(tb_job_t job);
      int bits = job_bits(job);
      int beats = job_beats(job);
      int pad = beats * 32 - bits;
      for (int w = 0; w < beats; w++) begin
        tb_word_t word;
        for (int i = 0; i < 32; i++) begin
          int t = 32 * w + i - pad;
          word.data[i] = t >= 0 ? pass_bit(t) : 1'b0;
          t = 32 * w + i;
          word.raw[i] = t < bits ? pass_bit(t) : 1'b0;
        end
        if (w >= received.size()) fill_words++;
        word.first = w == 0;
        word.last = w == beats - 1;
        word.job = job.job;
        word.code = job.code;
        word.shortening = job.shortening;
        if (job.route == ROUTE_HARD) hard_words.push_back(word);
        else enc_words.push_back(word);
      end
    endfunction

    function automatic void close_pass(logic framing);
      tb_job_t   job = jobs[head];
      tb_event_t closing;
      closing.kind = EVENT_CLOSE;
      closing.job = job.job;
      closing.pass = pass_index;
      closing.last = pass_index == job.passes - 1;
      closing.framing = framing;
      events.push_back(closing);
      if (framing) framing_closes++;
      if (job.route == ROUTE_ENC || job.route == ROUTE_HARD && pass_index == 0) emit_words(job);
      open = 1'b0;
      received.delete();
      if (closing.last) begin
        head++;
        pass_index = 0;
      end else begin
        pass_index++;
      end
    endfunction

    function automatic void drop();
      tb_event_t dropped;
      dropped.kind = EVENT_DROP;
      dropped.job = 0;
      dropped.pass = 0;
      dropped.last = 1'b0;
      dropped.framing = 1'b0;
      events.push_back(dropped);
    endfunction

    function automatic void take_data(tb_beat_t beat);
      tb_job_t job = jobs[head];
      int beats = job_beats(job);
      int index = received.size();
      logic [31:0] raw = beat.data;
      if (index == beats - 1 && job_bits(job) % 32 != 0) begin
        raw = raw & ((32'd1 << (job_bits(job) % 32)) - 1);
      end
      received.push_back(beat.data);
      if (job.route == ROUTE_HARD || job.route == ROUTE_SOFT) begin
        tb_write_t write;
        write.addr = (pass_index << 7) | (job.job << 5) | index;
        write.data = raw;
        writes.push_back(write);
      end
      open = 1'b1;
      if (index == beats - 1) close_pass(!beat.last);
      else if (beat.last) close_pass(1'b1);
    endfunction

    // The job that a first beat names among those that still expect passes, NAMES_NONE when it
    // names none, or NAMES_BEYOND when the job may be out of the stand-in's waiting list
    function automatic int named_job(tb_beat_t beat);
      for (int index = head; index < jobs.size(); index++) begin
        if (beat.tag == jobs[index].tag) begin
          if (index >= head + PENDING_DEPTH) return NAMES_BEYOND;
          if (beat.pass < jobs[index].passes && (index != head || beat.pass >= pass_index)) begin
            return index;
          end
          return NAMES_NONE;
        end
      end
      return NAMES_NONE;
    endfunction

    // Returns 0 when the outcome of the beat depends on timing that the model does not follow
    function automatic bit step(tb_beat_t beat);
      forever begin
        int named;
        if (open) begin
          if (!beat.first) begin
            take_data(beat);
            return 1'b1;
          end
          close_pass(1'b1);
          continue;
        end
        if (!beat.first) begin
          drop();
          return 1'b1;
        end
        named = named_job(beat);
        if (named == NAMES_BEYOND) return 1'b0;
        if (named == NAMES_NONE) begin
          drop();
          return 1'b1;
        end
        if (named == head && beat.pass == pass_index) begin
          take_data(beat);
          return 1'b1;
        end
        close_pass(1'b1);
      end
    endfunction

    function automatic void predict(tb_beat_t beats[$]);
      head = 0;
      pass_index = 0;
      open = 1'b0;
      received.delete();
      events.delete();
      hard_words.delete();
      enc_words.delete();
      writes.delete();
      reachable = 0;
      framing_closes = 0;
      fill_words = 0;
      foreach (beats[i]) begin
        if (!step(beats[i])) break;
        reachable++;
      end
    endfunction

    // Jobs whose passes have all closed
    function automatic int closed_jobs();
      return head;
    endfunction
  endclass

endpackage
