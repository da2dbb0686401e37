#pragma once

#include <string>

// Cover points whose state lies between units. Every listed point is written with its count,
// zero included, so that a missing point can be told from an unreached one.
void tb_cover(const std::string& name);
bool tb_cover_write(const std::string& path);
