// In-order queue whose entries become visible at their due cycle
class tb_delay_fifo #(
    type T = int
);
  T items[$];
  longint due[$];
  longint last_due;

  // A later entry never overtakes an earlier one
  function void push(T item, longint when);
    if (when < last_due) when = last_due;
    items.push_back(item);
    due.push_back(when);
    last_due = when;
  endfunction

  function bit ready(longint now);
    return items.size() != 0 && due[0] <= now;
  endfunction

  function T pop();
    void'(due.pop_front());
    return items.pop_front();
  endfunction

  function int unsigned size();
    return items.size();
  endfunction

  function void clear();
    items.delete();
    due.delete();
    last_due = 0;
  endfunction
endclass
