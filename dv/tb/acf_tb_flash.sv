// Flash-channel model: builds every read pass from its codeword and error pattern and streams it,
// taking a tracked job's reads at the offset of its slot
module acf_tb_flash #(
    parameter int MAX_ITEMS   = 16384,
    parameter int MAX_IMAGES  = 16384,
    parameter int MAX_WORDS   = 1 << 18,
    parameter int MAX_JOBS    = 4096,
    parameter int MAX_RECORDS = 16384
) (
    input  logic        clk,
    input  logic        rst_n,
    input  int          gap_percent,
    // Stream
    output logic [31:0] tdata,
    output logic        tvalid,
    input  logic        tready,
    output logic        tlast,
    output logic [10:0] tuser,
    // Beat being presented
    output int          beat_item,
    output int          beat_index,
    output logic        beat_stray,
    output logic        beat_stray_wait,
    // Gate of the next item: its command must have been accepted, and a command that
    // turned out INVALID on a live tag has its passes skipped
    output int          gate_job,
    input  logic        gate_open,
    output int          skip_job,
    input  logic        gate_skip,
    // Read offsets of the block, and the offset taken for a job's passes in this cycle
    input  logic [63:0] read_offset,
    output int          offset_job,
    output int          offset_value
);

  localparam int NONE = 'hFFFF;
  localparam int OP_DECODE = 0;

  // Case data
  int item_job[MAX_ITEMS];
  int item_image[MAX_ITEMS];
  int item_read[MAX_ITEMS];
  int item_tuser[MAX_ITEMS];
  int item_beats[MAX_ITEMS];
  int item_tlast_at[MAX_ITEMS];
  int item_first[MAX_ITEMS];
  int item_gate[MAX_ITEMS];
  int item_skip_owner[MAX_ITEMS];
  int item_stray_from[MAX_ITEMS];
  int item_offset[MAX_ITEMS];
  int item_stray_wait[MAX_ITEMS];
  int image_base[MAX_IMAGES];
  int image_words[MAX_IMAGES];
  logic [31:0] image_mem[MAX_WORDS];
  int item_count = 0;

  // Jobs and their per-offset images, handed over by the testbench after each load
  int job_slot[MAX_JOBS];
  logic job_checked[MAX_JOBS];
  int job_record_base[MAX_JOBS];
  int job_records[MAX_JOBS];
  int record_offset[MAX_RECORDS];
  int record_image[MAX_RECORDS];

  // Offset each job is read at, taken at the first beat of its first pass
  logic job_sampled[MAX_JOBS];
  int job_last_item[MAX_JOBS];
  int job_image[MAX_JOBS];
  logic sample_pending;
  int sample_job;
  int sample_item;
  int sample_beat;

  int released;
  int next_item;
  int next_beat;
  int errors;
  int after_reset_item;

  function automatic void load(input string dir);
    int fd;
    int count;
    int fields[12];
    released = 0;
    next_item = 0;
    next_beat = 0;
    fd = $fopen({dir, "/items.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/items.txt", dir);
    count = 0;
    while ($fscanf(
        fd,
        "%h %h %h %h %h %h %h %h %h %h %h %h\n",
        fields[0],
        fields[1],
        fields[2],
        fields[3],
        fields[4],
        fields[5],
        fields[6],
        fields[7],
        fields[8],
        fields[9],
        fields[10],
        fields[11]
    ) == 12) begin
      if (count >= MAX_ITEMS) $fatal(1, "too many input passes in the case");
      item_job[count] = fields[0];
      item_image[count] = fields[1];
      item_read[count] = fields[2];
      item_tuser[count] = fields[3];
      item_beats[count] = fields[4];
      item_tlast_at[count] = fields[5];
      item_first[count] = fields[6];
      item_gate[count] = fields[7];
      item_skip_owner[count] = fields[8];
      item_stray_from[count] = fields[9];
      item_offset[count] = fields[10];
      item_stray_wait[count] = fields[11];
      count++;
    end
    $fclose(fd);
    item_count = count;
    fd = $fopen({dir, "/images.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/images.txt", dir);
    count = 0;
    while ($fscanf(
        fd, "%h %h\n", fields[0], fields[1]
    ) == 2) begin
      if (count >= MAX_IMAGES) $fatal(1, "too many images in the case");
      image_base[count]  = fields[0];
      image_words[count] = fields[1];
      count++;
    end
    $fclose(fd);
    $readmemh({dir, "/image.hex"}, image_mem);
    for (int job = 0; job < MAX_JOBS; job++) begin
      job_checked[job] = 1'b0;
      job_records[job] = 0;
      job_sampled[job] = 1'b0;
      job_last_item[job] = -1;
    end
  endfunction

  // A decode job that is not refused at admission is read at the offset of its slot. Only jobs
  // with records are read at an offset other than 0.
  function automatic void set_job(input int job, input int slot, input int op, input int invalid,
                                  input int record_base, input int records);
    if (job >= MAX_JOBS) $fatal(1, "job %0d is beyond the flash model's table", job);
    job_slot[job] = slot;
    job_checked[job] = op == OP_DECODE && invalid == 0;
    job_record_base[job] = record_base;
    job_records[job] = records;
  endfunction

  function automatic void set_record(input int record, input int offset, input int image);
    if (record >= MAX_RECORDS)
      $fatal(1, "track record %0d is beyond the flash model's table", record);
    record_offset[record] = offset;
    record_image[record]  = image;
  endfunction

  // Release every item up to and including last to the stream
  function automatic void release_items(input int last);
    if (last + 1 > item_count) $fatal(1, "release of item %0d beyond the case", last);
    if (last + 1 > released) released = last + 1;
  endfunction

  // Item whose first beat goes on the stream in the first cycle after the reset being applied.
  // It is presented ahead of its command's handshake, so it bypasses the gate.
  function automatic void present_after_reset(input int item);
    if (item != released || item >= item_count) begin
      $fatal(1, "first beat after reset names item %0d, but the next item is %0d", item, released);
    end
    after_reset_item = item;
  endfunction

  function automatic logic idle();
    return next_item >= released && !tvalid && after_reset_item == NONE;
  endfunction

  // The first beat of every released item has been on the port, where it may still be held
  function automatic logic first_beats_shown();
    if (after_reset_item != NONE) return 1'b0;
    return next_item >= released || (next_item == released - 1 && next_beat > 0);
  endfunction

  // Read r of the image: codeword xor error pattern r; beats past the image carry junk
  // Image of an item: a tracked job's passes come from the image of the offset it was read at
  function automatic int image_of(input int item);
    int job = item_job[item];
    if (job != NONE && job_records[job] != 0 && job_sampled[job]) return job_image[job];
    return item_image[item];
  endfunction

  function automatic logic [31:0] pass_word(input int item, input int beat);
    int image;
    int base;
    int words;
    image = image_of(item);
    base  = image_base[image];
    words = image_words[image];
    if (beat >= words) return $urandom();
    return image_mem[base+beat] ^ image_mem[base+(item_read[item]+1)*words+beat];
  endfunction

  assign gate_job = next_item < released ? item_gate[next_item] : NONE;
  assign skip_job = next_item < released ? item_skip_owner[next_item] : NONE;

  initial begin
    released = 0;
    next_item = 0;
    next_beat = 0;
    errors = 0;
    after_reset_item = NONE;
    tvalid = 1'b0;
    tdata = '0;
    tlast = 1'b0;
    tuser = '0;
    beat_item = -1;
    beat_index = -1;
    beat_stray = 1'b0;
    beat_stray_wait = 1'b0;
    offset_job = -1;
    offset_value = 0;
    sample_pending = 1'b0;
  end

  // The job's offset as the port shows it in this cycle, in which its pass 0 is first presented.
  // Called one time step after the edge that put the beat on the port.
  task automatic take_offset();
    int   job = sample_job;
    int   slot = job_slot[job];
    int   offset = int'(signed'(read_offset[8*slot+:8]));
    logic found = 1'b0;
    job_sampled[job] = 1'b1;
    offset_job   <= job;
    offset_value <= offset;
    if (job_records[job] == 0) begin
      if (offset != 0) begin
        errors++;
        $error("job %0d on slot %0d is read at offset %0d, but the case has reads at offset 0 only",
               job, slot, offset);
      end
      return;
    end
    for (
        int record = job_record_base[job];
        record < job_record_base[job] + job_records[job];
        record++
    ) begin
      if (record_offset[record] == offset) begin
        job_image[job] = record_image[record];
        found = 1'b1;
      end
    end
    if (!found) begin
      errors++;
      $error("job %0d on slot %0d is read at offset %0d, for which the case has no reads", job,
             slot, offset);
      job_image[job] = item_image[sample_item];
    end
    tdata <= pass_word(sample_item, item_offset[sample_item] + sample_beat);
  endtask

  // The offset is taken at the flagged first beat of the first pass that the block takes as the
  // job's. That is read 0 unless the case leaves read 0 out, as a framing fault may, and the
  // sequencer then starts the job's reads at read 1.
  task automatic present_beat();
    int job = item_job[next_item];
    logic pass_start = next_beat == 0 && item_first[next_item] != 0 &&
        item_stray_from[next_item] != 0;
    // A beat held over reset edges is presented again as the same pass
    if (job != NONE && job_checked[job] && pass_start && next_item != job_last_item[job]) begin
      if (job_records[job] != 0 && job_last_item[job] >= 0 &&
          item_read[next_item] <= item_read[job_last_item[job]]) begin
        errors++;
        $error("read %0d of tracked job %0d is presented after its read %0d",
               item_read[next_item], job, item_read[job_last_item[job]]);
      end
      if (job_last_item[job] < 0) begin
        sample_pending = 1'b1;
        sample_job = job;
        sample_item = next_item;
        sample_beat = next_beat;
      end
      job_last_item[job] = next_item;
    end
    tvalid <= 1'b1;
    tdata  <= pass_word(next_item, item_offset[next_item] + next_beat);
    tlast  <= next_beat == item_tlast_at[next_item];
    if (next_beat == 0 && item_first[next_item] != 0) begin
      tuser <= 11'(item_tuser[next_item]);
    end else begin
      tuser <= {1'b0, 10'($urandom())};
    end
    beat_item  <= next_item;
    beat_index <= next_beat;
    beat_stray <= next_beat >= item_stray_from[next_item];
    beat_stray_wait <= next_beat >= item_stray_from[next_item] &&
        next_beat < item_stray_from[next_item] + item_stray_wait[next_item];
    next_beat++;
    if (next_beat == item_beats[next_item]) begin
      next_item++;
      next_beat = 0;
    end
  endtask

  always @(posedge clk) begin
    offset_job <= -1;
    sample_pending = 1'b0;
    if (!rst_n) begin
      // Passes released before the reset are never sent
      next_item = released;
      next_beat = 0;
      tvalid <= 1'b0;
      beat_item <= -1;

      // Presented again at every reset edge after the request, which may be made before or after
      // this block runs at an edge. The beat is then on the port in the first cycle after reset.
      if (after_reset_item != NONE) begin
        release_items(after_reset_item);
        next_item = after_reset_item;
        present_beat();
      end
    end else begin
      after_reset_item = NONE;
      if (!tvalid || tready) begin
        tvalid <= 1'b0;
        beat_item <= -1;
        tdata <= $urandom();
        tuser <= 11'($urandom());
        tlast <= 1'($urandom());
        if (next_item < released && (item_gate[next_item] == NONE || gate_open)) begin
          if (item_skip_owner[next_item] != NONE && gate_skip) begin
            next_item++;
            next_beat = 0;
          end else if ($urandom_range(99) >= gap_percent) begin
            present_beat();
          end
        end
      end
    end

    // The offset shows on the port only after this edge
    if (sample_pending) begin
      #1;
      take_offset();
    end
  end

endmodule
