// ============================================================================
// factor.f : engine unit bench sources with the engine cover points
// ============================================================================
-F ../unit/factor/factor.f
../tb/ino_factor_cover.sv
