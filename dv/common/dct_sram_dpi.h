// Backdoor access to the behavioral SRAM models by SRAM_ID
#pragma once

#include <cstdint>
#include <functional>
#include <string>
#include <vector>

// A model with several designs files each SRAM under the owner that the rule
// gives for its scope name (owner 0 without a rule), and every call below
// reaches the SRAMs of the selected owner
void dct_sram_set_owner_rule(std::function<int(const std::string&)> rule);
void dct_sram_select_owner(int owner);

bool dct_sram_known(int sram_id);
int dct_sram_depth(int sram_id);
int dct_sram_width(int sram_id);
std::vector<int> dct_sram_ids();

// Bit access. The bit is counted from the LSB of the row as it sits on
// ram_wdata. Each call returns false (or -1) for an unknown SRAM or a row or
// bit out of range.
bool dct_sram_flip_bit(int sram_id, int row, int bit);
int dct_sram_peek_bit(int sram_id, int row, int bit);
bool dct_sram_poke_bit(int sram_id, int row, int bit, int value);

// Whole rows as 32-bit words, word 0 holding bits 31:0
bool dct_sram_read_row(int sram_id, int row, std::vector<uint32_t>& words);
bool dct_sram_write_row(int sram_id, int row, const std::vector<uint32_t>& words);
