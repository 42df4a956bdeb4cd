// Rows as the memory serves them: the sweeps of a job counted by their first
// burst, with each sweep's changed logits and error responses.

class shr_topp_row_slot;
  longint unsigned addr;
  int length;
  int beats;
  shr_topp_row row;
  int sweeps;  // ARs seen at the row's first beat
  bit changed[int][int];  // beats with changed logits, by sweep
  bit failing[int][int];  // beats with an error response, by sweep
  bit keep_served;  // record logits served from memory that differ from the row as overrides
  int served_changes;
endclass

class shr_topp_memory_view extends shr_read_source;

  // Every row sits alone in its own region, so the region of an address names the row.
  localparam int REGION_SHIFT = 21;

  shr_topp_row_slot slots[longint unsigned];

  function void add(longint unsigned addr, int length, shr_topp_row row);
    shr_topp_row_slot slot;
    slot = new();
    slot.addr = addr;
    slot.length = length;
    slot.beats = (length + 15) / 16;
    slot.row = row;
    slot.sweeps = 0;
    slots[addr>>REGION_SHIFT] = slot;
  endfunction

  function shr_topp_row_slot slot_of(longint unsigned addr);
    if (!slots.exists(addr >> REGION_SHIFT)) return null;
    return slots[addr>>REGION_SHIFT];
  endfunction

  function void mark_change(longint unsigned addr, int sweep, int index);
    shr_topp_row_slot slot;
    slot = slot_of(addr);
    if (slot != null) slot.changed[sweep][index/16] = 1;
  endfunction

  function void mark_error(longint unsigned addr, int sweep, int beat);
    shr_topp_row_slot slot;
    slot = slot_of(addr);
    if (slot != null) slot.failing[sweep][beat] = 1;
  endfunction

  virtual function void fill(shr_read_burst burst);
    shr_topp_row_slot slot;
    int first;
    int sweep;
    if (burst.id != TOPP_ID_LOGITS) return;
    slot = slot_of(burst.addr);
    if (slot == null || burst.addr < slot.addr) return;
    first = int'((burst.addr - slot.addr) / 64);
    if (first == 0) slot.sweeps++;
    sweep = slot.sweeps;
    if (sweep < 1 || sweep > 4) return;
    for (int beat = 0; beat < burst.beats; beat++) begin
      int index;
      index = first + beat;
      if (index >= slot.beats) break;
      if (slot.changed.exists(sweep) && slot.changed[sweep].exists(index)) begin
        for (int lane = 0; lane < 16; lane++) begin
          if (16 * index + lane < slot.length) begin
            burst.data[beat][32*lane+:32] = slot.row.logit(sweep, 16 * index + lane);
          end
        end
      end
      if (slot.failing.exists(sweep) && slot.failing[sweep].exists(index)) begin
        burst.resp[beat] = slot.row.resp(sweep, index);
      end

      // a row that other writes land in is modelled as the sweep saw it
      if (slot.keep_served) begin
        for (int lane = 0; lane < 16; lane++) begin
          int unsigned position;
          position = 16 * index + lane;
          if (position < slot.length && burst.data[beat][32*lane+:32] !== slot.row.logit(
                  sweep, position
              )) begin
            slot.row.override(sweep, position, burst.data[beat][32*lane+:32]);
            slot.served_changes++;
          end
        end
      end
    end
  endfunction

endclass
