#pragma once

#include "verilated_save.h"

class Vwdw_top;

VerilatedSerialize& operator<<(VerilatedSerialize& os, Vwdw_top& top);
VerilatedDeserialize& operator>>(VerilatedDeserialize& os, Vwdw_top& top);
