// One core operation and its result
class tb_op;
  static int unsigned next_serial;

  int unsigned serial;
  core_op_e kind;
  line_key_t line;
  int unsigned word;

  // Store payload
  int unsigned parts;
  beat_t beat[2];
  be_t be[2];
  data_t data[2];

  // Atomics
  addr_t addr;
  bit size64;
  amo_op_e amo;
  bit [63:0] operand;
  bit [63:0] compare;

  // Raw direct request, answered by one flit
  dreq_flit_t raw[2];
  int unsigned raw_parts;

  bit drop_after;
  bit aborted;
  tb_op forward[$];

  // Progress
  bit issued;
  bit done;
  bit before_mark;
  longint issue_cycle;
  longint accept_cycle = -1;
  longint served_from = -1;
  longint done_cycle;
  tid_t tid;
  int unsigned l1_id;
  int write_id = -1;

  // Result
  bit [63:0] value;
  bit poison;
  line_data_t line_value;
  line_poison_t line_poison;
  drsp_op_e rsp_op;
  drsp_err_e err;

  function new(core_op_e kind = OP_LOAD);
    this.kind = kind;
    serial = next_serial++;
  endfunction

  function string describe();
    return $sformatf("%s of L1 %0d, line %h word %0d serial %0d", kind.name(), l1_id, line, word,
                     serial);
  endfunction
endclass
