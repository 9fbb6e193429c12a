// Counter unit reference model

package tb_trm_counter_pkg;

  import trm_pkg::*;

  typedef logic [63:0] count_t;

  // One register access with its expected answer
  typedef struct packed {
    logic        write;
    logic [19:0] addr;
    logic [31:0] wdata;
    logic        check;
    logic [31:0] expect_rdata;
    logic        expect_error;
  } reg_op_t;

  // A stored triggered command
  typedef struct {
    int unsigned  id;
    int unsigned  index;
    count_t       threshold;
    trm_release_t command;
    bit           at_once;
    bit           sweep;    // listed when its queue's sweep began
  } post_t;

  typedef enum int unsigned {
    POST_AT_ONCE,
    POST_FIRST,
    POST_APPEND,
    POST_PREPEND,
    POST_MIDDLE,
    POST_KINDS
  } post_kind_e;

  // Counters, their ordered lists and the releases that they owe, as the
  // specification gives them: every success update releases each listed
  // operation whose threshold the new count reaches, in list order, and a
  // register write releases nothing
  class counter_model;
    count_t success[NumCounters];
    count_t failure[NumCounters];
    int unsigned lists[NumCounters][$];
    int unsigned owed[NumCounters][$];
    post_t posts[int unsigned];
    int unsigned post_kinds[POST_KINDS];
    int unsigned released;
    int unsigned owed_count;
    int unsigned listed_count;
    int unsigned run_releases;
    int unsigned longest_run;
    int unsigned cancelled;
    int unsigned overtaken[int unsigned];
    int unsigned excused;

    // Register halves
    bit held_valid;
    logic [19:0] held_addr;
    logic [31:0] held_low;
    bit capture_valid;
    logic [19:0] capture_addr;
    logic [31:0] capture_high;

    function new();
      for (int unsigned i = 0; i < NumCounters; i++) begin
        success[i] = 'x;
        failure[i] = 'x;
      end
      reset();
      for (int unsigned k = 0; k < POST_KINDS; k++) post_kinds[k] = 0;
      released = 0;
      cancelled = 0;
      excused = 0;
      run_releases = 0;
      longest_run = 0;
    endfunction

    // Forget every list and owed release, as a reset of the unit does
    function void reset();
      for (int unsigned i = 0; i < NumCounters; i++) begin
        lists[i].delete();
        owed[i].delete();
      end
      posts.delete();
      overtaken.delete();
      owed_count = 0;
      listed_count = 0;
      held_valid = 1'b0;
      capture_valid = 1'b0;
    endfunction

    function int unsigned owed_total_count();
      return owed_count;
    endfunction

    function int unsigned listed_total();
      return listed_count;
    endfunction

    function count_t head_threshold(int unsigned index);
      return posts[lists[index][0]].threshold;
    endfunction

    // Move every listed operation that the count reaches to the owed queue
    function void release_due(int unsigned index);
      int unsigned run = 0;
      while (lists[index].size() != 0 && head_threshold(
          index
      ) <= success[index]) begin
        owed[index].push_back(lists[index].pop_front());
        owed_count++;
        listed_count--;
        run++;
      end
      run_releases += run;
      if (run > longest_run) longest_run = run;
    endfunction

    function void set_success(int unsigned index, count_t value, bit releases);
      success[index] = value;
      if (releases) release_due(index);
    endfunction

    function void completion(trm_cpl_t cpl);
      int unsigned index;
      if (!cpl.counter.enable) return;
      index = int'(cpl.counter.index);
      if (index >= NumCounters) return;
      if (cpl.status == ST_OK) begin
        set_success(index, success[index] + 64'd1, 1'b1);
      end else begin
        failure[index] = failure[index] + 64'd1;
      end
    endfunction

    function void post(trm_ctr_cmd_t cmd, output post_kind_e kind);
      post_t entry;
      int unsigned position;
      entry.id = cmd.cmd.local_addr[31:0];
      entry.index = int'(cmd.cmd.payload[PayTriggerCounterLsb+:11]) % NumCounters;
      entry.threshold = cmd.cmd.payload[PayThresholdLsb+:64];
      entry.command = '0;
      entry.command.cmd = cmd.cmd;
      entry.command.queue = cmd.queue;
      entry.command.ring_index = cmd.ring_index;
      entry.command.count_select = cmd.count_select;
      entry.at_once = 1'b0;
      entry.sweep = 1'b0;
      posts[entry.id] = entry;

      // Release at once only if nothing listed is at or below the count
      if (entry.threshold <= success[entry.index]
          && (lists[entry.index].size() == 0
              || head_threshold(
              entry.index
          ) > success[entry.index])) begin
        owed[entry.index].push_back(entry.id);
        owed_count++;
        posts[entry.id].at_once = 1'b1;
        kind = POST_AT_ONCE;
      end else begin
        // Insert behind every listed operation at or below the threshold
        position = 0;
        while (position < lists[entry.index].size()
               && posts[lists[entry.index][position]].threshold <= entry.threshold) begin
          position++;
        end
        if (lists[entry.index].size() == 0) kind = POST_FIRST;
        else if (position == lists[entry.index].size()) kind = POST_APPEND;
        else if (position == 0) kind = POST_PREPEND;
        else kind = POST_MIDDLE;
        lists[entry.index].insert(position, entry.id);
        listed_count++;
      end
      post_kinds[kind]++;
    endfunction

    function void command(trm_ctr_cmd_t cmd, output post_kind_e kind);
      int unsigned index;
      count_t value;
      kind  = POST_KINDS;
      index = int'(cmd.cmd.counter.index);
      value = cmd.cmd.payload[63:0];
      case (cmd.kind)
        CTR_CMD_POST: post(cmd, kind);
        CTR_CMD_ADD: if (index < NumCounters) set_success(index, success[index] + value, 1'b1);
        CTR_CMD_SET: if (index < NumCounters) set_success(index, value, 1'b1);
        default: ;
      endcase
    endfunction

    // Mark the listed posts of a queue whose sweep begins
    function void sweep(logic [QueueW-1:0] queue);
      for (int unsigned index = 0; index < NumCounters; index++) begin
        foreach (lists[index][i]) begin
          if (posts[lists[index][i]].command.queue == queue) posts[lists[index][i]].sweep = 1'b1;
        end
      end
    endfunction

    // Posts of a queue still listed or owed
    function int unsigned held_of(logic [QueueW-1:0] queue);
      int unsigned held = 0;
      foreach (posts[id]) if (posts[id].command.queue == queue) held++;
      return held;
    endfunction

    // Check a release against the posts of its counter. A list release must
    // be owed and leave behind every owed post of its counter and queue that
    // lies ahead of it in list order. A post that the unit held back while its
    // counter was busy may instead be placed later and released at once,
    // after list releases ahead of which the model put it, so such an
    // overtake is only noted here and excused by that release at once. A
    // swept post may come cancelled instead.
    function string take_release(trm_release_t command);
      int unsigned id;
      int unsigned index;
      int position;
      bit in_list;
      id = command.cmd.local_addr[31:0];
      if (!posts.exists(id)) return $sformatf("release of unknown post %0d", id);
      index = posts[id].index;
      if (command.cmd !== posts[id].command.cmd || command.queue !== posts[id].command.queue
          || command.ring_index !== posts[id].command.ring_index
          || command.count_select !== posts[id].command.count_select) begin
        return $sformatf("post %0d released altered", id);
      end
      position = -1;
      foreach (owed[index][i]) if (owed[index][i] == id) position = i;
      in_list = 1'b0;
      foreach (lists[index][i]) if (lists[index][i] == id) in_list = 1'b1;
      if (command.cancelled) begin
        if (!posts[id].sweep) return $sformatf("post %0d cancelled with no sweep", id);
        if (overtaken.exists(id)) begin
          overtaken.delete(id);
          excused++;
        end
        if (position >= 0) begin
          owed[index].delete(position);
          owed_count--;
        end else if (in_list) begin
          foreach (lists[index][i]) begin
            if (lists[index][i] == id) begin
              lists[index].delete(i);
              break;
            end
          end
          listed_count--;
        end else begin
          return $sformatf("cancelled post %0d is neither listed nor owed", id);
        end
        posts.delete(id);
        cancelled++;
        return "";
      end
      if (position < 0) begin
        return $sformatf(
            "post %0d (threshold %0d) released early, counter %0d at %0d",
            id,
            posts[id].threshold,
            index,
            success[index]
        );
      end
      if (command.at_once) begin
        if (overtaken.exists(id)) begin
          overtaken.delete(id);
          excused++;
        end
      end else begin
        if (overtaken.exists(id)) begin
          return $sformatf("post %0d released from the list after post %0d of a higher place", id,
                           overtaken[id]);
        end
        // Posts released at once in the model leave in any order
        for (int i = 0; i < position; i++) begin
          if (!posts[id].at_once && !posts[owed[index][i]].at_once
              && posts[owed[index][i]].command.queue == command.queue) begin
            overtaken[owed[index][i]] = id;
          end
        end
      end
      owed[index].delete(position);
      owed_count--;
      posts.delete(id);
      released++;
      return "";
    endfunction

    function logic [63:0] value_of(int unsigned index, bit is_failure);
      return is_failure ? failure[index] : success[index];
    endfunction

    // Apply one accepted register access and work out its read value
    function void register_access(inout reg_op_t op);
      int unsigned index;
      bit is_failure;
      bit high;
      logic [19:0] low_addr;
      count_t value;
      index = int'(op.addr) / 16;
      is_failure = op.addr[3];
      high = op.addr[2];
      low_addr = op.addr & ~20'h4;
      op.expect_error = (index >= NumCounters) || (op.addr[1:0] != 2'b00);
      op.expect_rdata = '0;
      if (op.expect_error) return;
      if (!op.write) begin
        if (!high) begin
          op.expect_rdata = value_of(index, is_failure) [31:0];
          capture_valid = 1'b1;
          capture_addr = low_addr;
          capture_high = value_of(index, is_failure) [63:32];
        end else if (capture_valid && capture_addr == low_addr) begin
          op.expect_rdata = capture_high;
          capture_valid   = 1'b0;
        end else begin
          op.expect_rdata = value_of(index, is_failure) [63:32];
        end
        return;
      end
      if (!high) begin
        held_valid = 1'b1;
        held_addr  = low_addr;
        held_low   = op.wdata;
        return;
      end
      value = value_of(index, is_failure);
      value[63:32] = op.wdata;
      if (held_valid && held_addr == low_addr) value[31:0] = held_low;
      held_valid = 1'b0;
      if (is_failure) failure[index] = value;
      else set_success(index, value, 1'b0);
    endfunction

  endclass

endpackage
