// Types shared by the stream gate and its updater and sequencer
package omp_sg_pkg;
  import omp_pkg::*;

  // List RAM: three banks of every instance's list, the admin bank that
  // software writes and two run banks that take turns as the operational one
  localparam int unsigned SgBankWidth = 2;
  localparam int unsigned SgIndexWidth = 4;
  localparam int unsigned SgLenWidth = 5;
  localparam logic [SgBankWidth-1:0] BankAdmin = 2'd0;
  localparam logic [SgBankWidth-1:0] BankRun0 = 2'd1;
  localparam logic [SgBankWidth-1:0] BankRun1 = 2'd2;

  // Events are applied this far ahead of the PTP time, which covers the
  // updater's worst delay from a change time to the state a lookup sees
  localparam int unsigned SgLeadNs = 64;

  typedef struct packed {
    logic                open;
    logic                ipv_valid;
    logic [IpvWidth-1:0] ipv;
  } omp_sg_gate_t;

  typedef struct packed {
    omp_sg_gate_t gate;
    logic [31:0]  interval;
  } omp_sg_entry_t;

  typedef struct packed {
    logic [SgLenWidth-1:0] len;
    logic [31:0]           cycle;
    logic [31:0]           ext;
    omp_time_t             base;
  } omp_sg_params_t;

  // Kind of the next event: an entry inside a cycle, a cycle start, or the
  // first entry of a new list at ConfigChangeTime
  typedef enum logic [1:0] {
    EvEntry      = 2'd0,
    EvCycleStart = 2'd1,
    EvChange     = 2'd2
  } omp_sg_ev_e;

  typedef struct packed {
    logic [SgBankWidth-1:0] bank;
    logic [StreamGateWidth-1:0] gate;
    logic [SgIndexWidth-1:0] index;
  } omp_sg_addr_t;

  // Sequencer to updater, acted on in the cycle it is valid
  typedef enum logic [2:0] {
    CmdNone  = 3'd0,
    CmdPend  = 3'd1,
    CmdSwap  = 3'd2,
    CmdStage = 3'd3,
    CmdDrop  = 3'd4,
    CmdStop  = 3'd5
  } omp_sg_cmd_e;

  typedef struct packed {
    omp_sg_cmd_e                op;
    logic [StreamGateWidth-1:0] gate;
    omp_sg_params_t             params;
    omp_time_t                  cct;
    omp_time_t                  cct_early;
    omp_time_t                  at;
    omp_sg_entry_t              entry;
    logic [SgIndexWidth-1:0]    index;
    omp_sg_ev_e                 ev;
    omp_time_t                  cycle_start;
  } omp_sg_cmd_t;

  // Instance status, updater to the register file and the sequencer
  typedef struct packed {
    logic           run;
    logic           pend;
    logic           busy;
    logic           run_sel;
    omp_sg_params_t oper;
    omp_time_t      cct;
    omp_sg_gate_t   cur;
    omp_sg_gate_t   prev;
    omp_time_t      eff;
  } omp_sg_inst_t;

  // Admin values of one instance, register file to the others
  typedef struct packed {
    logic           enable;
    omp_sg_gate_t   gate;
    logic           cir_enable;
    omp_sg_params_t params;
  } omp_sg_admin_t;

endpackage
